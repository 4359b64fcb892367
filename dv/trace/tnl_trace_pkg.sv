// =============================================================================
// tnl_trace_pkg.sv : trace file reader and replay core driver
// =============================================================================

package tnl_trace_pkg;
  import tnl_pkg::*;
  import tnl_tb_pkg::*;

  // ===========================================================================
  // One access of the instruction-set simulator
  // ===========================================================================
  class tnl_trace_record;
    bit              is_store;
    int unsigned     index;
    logic [XLEN-1:0] pc;
    string           mnemonic;
    logic [XLEN-1:0] addr;
    int unsigned     size;
    string           ext;
    logic [XLEN-1:0] value;
    int unsigned     commits;

    function string describe();
      return $sformatf("%s (trace access %0d, pc %h, address %h, %0d bytes)", mnemonic, index, pc, addr,
                       size);
    endfunction
  endclass

  // ===========================================================================
  // Replay driver
  // ===========================================================================
  class tnl_trace_driver;

    tnl_tb_env       env;
    string           program_name;
    string           run_label;
    tnl_trace_record records[$];
    tnl_trace_record by_program_index[int unsigned];
    logic [511:0]    initial_lines[longint unsigned];
    logic [511:0]    final_lines[longint unsigned];
    bit              end_seen;
    int unsigned     end_loads;
    int unsigned     end_stores;
    int unsigned     loads_compared;
    int unsigned     mismatches;
    int unsigned     lines_compared;
    int unsigned     line_mismatches;
    bit              replay_done;

    localparam int unsigned MISMATCHES_SHOWN = 20;
    localparam int unsigned FETCH_AHEAD = 48;

    // PMA region 0 of the Bare map
    localparam logic [XLEN-1:0] MEMORY_BASE  = 64'h0000_0000_8000_0000;
    localparam logic [XLEN-1:0] MEMORY_BYTES = 64'h0000_0000_1000_0000;

    function new(tnl_tb_env env, string program_name, string run_label);
      this.env          = env;
      this.program_name = program_name;
      this.run_label    = run_label;
    endfunction

    // =========================================================================
    // Trace file
    // =========================================================================
    function bit read(string path);
      int              fd;
      string           text;
      string           kind;
      int unsigned     line_number = 0;
      int unsigned     loads = 0;
      int unsigned     stores = 0;
      logic [XLEN-1:0] line_addr;
      logic [511:0]    data;
      int unsigned     instructions;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_fail($sformatf("trace file %s cannot be opened", path));
        return 1'b0;
      end

      while ($fgets(text, fd) != 0) begin
        line_number++;
        if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
        if (end_seen) begin
          tb_fail($sformatf("%s:%0d: record after the end record", path, line_number));
          break;
        end
        case (text[0])
          "I", "F": begin
            if ($sscanf(text, "%s %h %h", kind, line_addr, data) != 3 || line_addr[5:0] != 0) begin
              tb_fail($sformatf("%s:%0d: bad line record", path, line_number));
              break;
            end
            if (kind == "I") initial_lines[longint'(line_addr)] = data;
            else final_lines[longint'(line_addr)] = data;
          end
          "L", "S": begin
            tnl_trace_record record = new();
            if ($sscanf(text, "%s %d %h %s %h %d %s %h", kind, record.index, record.pc, record.mnemonic,
                        record.addr, record.size, record.ext, record.value) != 8 ||
                record.index != records.size() || !(record.size inside {1, 2, 4, 8}) ||
                (kind == "S") != (record.ext == "-") || !(record.ext inside {"z", "s", "f", "-"})) begin
              tb_fail($sformatf("%s:%0d: bad access record", path, line_number));
              break;
            end
            record.is_store = (kind == "S");
            if (record.is_store) stores++;
            else loads++;
            records.push_back(record);
          end
          "E": begin
            if ($sscanf(text, "%s %d %d %d", kind, instructions, end_loads, end_stores) != 4) begin
              tb_fail($sformatf("%s:%0d: bad end record", path, line_number));
              break;
            end
            end_seen = 1'b1;
          end
          default: begin
            tb_fail($sformatf("%s:%0d: unknown record '%s'", path, line_number, text));
            break;
          end
        endcase
      end
      $fclose(fd);

      // A truncated file must not pass as a shorter program
      if (!failed && !end_seen) tb_fail($sformatf("%s has no end record", path));
      if (!failed && (loads != end_loads || stores != end_stores)) begin
        tb_fail($sformatf("%s holds %0d loads and %0d stores, its end record says %0d and %0d", path, loads,
                          stores, end_loads, end_stores));
      end
      if (!failed && records.size() == 0) tb_fail($sformatf("%s holds no access", path));
      foreach (records[i]) begin
        if (failed) break;
        if (records[i].addr < MEMORY_BASE || records[i].addr + records[i].size > MEMORY_BASE + MEMORY_BYTES) begin
          tb_fail($sformatf("%s: %s lies outside the cacheable region at %h", path, records[i].describe(),
                            MEMORY_BASE));
          break;
        end
        for (longint unsigned line = records[i].addr >> 6;
             line <= (records[i].addr + records[i].size - 1) >> 6; line++) begin
          if (!initial_lines.exists(line << 6) || !final_lines.exists(line << 6)) begin
            tb_fail($sformatf("%s: line %h of %s has no initial or final image", path, line << 6,
                              records[i].describe()));
            break;
          end
        end
      end
      return !failed;
    endfunction

    // =========================================================================
    // Memory behind the home and in the reference model
    // =========================================================================
    function void preload();
      foreach (initial_lines[line]) begin
        env.home.memory.write_line(LINE_ADDR_BITS'(line >> LINE_OFF_BITS), initial_lines[line]);
        for (int b = 0; b < 64; b++) begin
          tnl_byte_state state = new(initial_lines[line][8*b+:8]);
          env.ref_model.bytes[line+longint'(b)] = state;
        end
      end
    endfunction

    // =========================================================================
    // Ops in program order
    // =========================================================================
    function tnl_op make_op(tnl_trace_record record);
      tnl_op     op;
      mem_size_e size;
      case (record.size)
        1:       size = SIZE_1;
        2:       size = SIZE_2;
        4:       size = SIZE_4;
        default: size = SIZE_8;
      endcase
      op = env.core.new_op(record.is_store, record.addr, size, record.ext == "s", record.ext == "f",
                           $sformatf("%s pc %h", record.mnemonic, record.pc));
      if (record.is_store) begin
        op.store_data    = record.value;
        op.fresh_data    = 1'b0;
        op.data_assigned = 1'b1;
      end
      by_program_index[op.program_index] = record;
      return op;
    endfunction

    // =========================================================================
    // Commit monitor
    // =========================================================================
    // The core model pops committed ops from the front of its ROB, at most
    // RETIRE_WIDTH per cycle, during its drive step one time unit after the edge
    task monitor();
      tnl_op head[$];
      forever begin
        @(posedge env.vif.clk_i);
        head.delete();
        for (int i = 0; i < env.core.rob.size() && i < RETIRE_WIDTH; i++) head.push_back(env.core.rob[i]);
        #2;
        foreach (head[i]) if (head[i].committed) check_commit(head[i]);
      end
    endtask

    function void check_commit(tnl_op op);
      tnl_trace_record record;
      if (!by_program_index.exists(op.program_index)) begin
        tb_fail($sformatf("%s committed, but it is not an op of the trace", op.describe()));
        return;
      end
      record = by_program_index[op.program_index];
      record.commits++;
      if (record.commits > 1) tb_fail($sformatf("%s committed a second time", record.describe()));
      if (op.is_store) return;
      loads_compared++;
      if (op.wb_data !== record.value) begin
        string message;
        message = $sformatf("trace mismatch: %s returned %h, the simulator loaded %h", record.describe(),
                            op.wb_data, record.value);
        mismatches++;
        tb_fail_late("trace load mismatch", message);
        if (mismatches > 1 && mismatches <= MISMATCHES_SHOWN) tb_info(message);
      end
    endfunction

    // =========================================================================
    // Final memory against the simulator
    // =========================================================================
    function void compare_final();
      foreach (final_lines[line]) begin
        logic [511:0] data = env.home.memory.read_line(LINE_ADDR_BITS'(line >> LINE_OFF_BITS));
        lines_compared++;
        if (data !== final_lines[line]) begin
          int first = 0;
          while (first < 63 && data[8*first+:8] === final_lines[line][8*first+:8]) first++;
          line_mismatches++;
          tb_fail_late("final line mismatch", $sformatf(
                       "final memory: line %h differs from the simulator, first at byte %0d (%h, expected %h)",
                       line, first, data[8*first+:8], final_lines[line][8*first+:8]));
        end
      end
    endfunction

    function void report();
      $display("MEASURE trace replay %s (%s): %0d accesses, %0d loads compared, %0d mismatches, %0d of %0d final lines differ%s",
               program_name, run_label, records.size(), loads_compared, mismatches, line_mismatches, lines_compared,
               choose(replay_done, "", " (replay not finished)"));
    endfunction

    // =========================================================================
    // Run
    // =========================================================================
    task run(string path);
      int unsigned next = 0;
      test_name = {"trace_", program_name};
      fork
        env.main_loop();
      join_none
      env.reset_cycles_left = 6;
      if (!read(path)) begin
        env.finish();
        return;
      end
      env.setup_bare();
      preload();
      fork
        monitor();
      join_none
      env.tick(12);

      while (next < records.size() && !failed) begin
        while (env.core.fetch_queue.size() < FETCH_AHEAD && next < records.size()) begin
          env.core.push(make_op(records[next]));
          next++;
        end
        env.tick();
      end

      if (!failed) env.finish_test();
      if (!failed) begin
        foreach (records[i]) begin
          if (records[i].commits == 0) begin
            tb_fail($sformatf("%s never committed", records[i].describe()));
            break;
          end
        end
      end
      if (!failed) compare_final();
      replay_done = !failed;
      env.finish();
    endtask

  endclass

endpackage
