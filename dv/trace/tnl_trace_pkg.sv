// =============================================================================
// tnl_trace_pkg.sv : trace file reader and replay core driver
// =============================================================================

package tnl_trace_pkg;
  import tnl_pkg::*;
  import tnl_tb_pkg::*;

  // ===========================================================================
  // One memory instruction of the instruction-set simulator
  // ===========================================================================
  class tnl_trace_record;
    string           kind;        // L, S, A or B, as in the file
    uop_type_e       uop;
    amo_op_e         amo_op;
    int unsigned     index;
    logic [XLEN-1:0] pc;
    string           mnemonic;
    logic [XLEN-1:0] addr;
    int unsigned     size;
    string           ext;
    bit              aq;
    bit              rl;
    logic [3:0]      fence_pred;  // {I, O, R, W}
    logic [3:0]      fence_succ;
    bit              fence_tso;
    logic [XLEN-1:0] data;        // AMO operand or SC data
    logic [XLEN-1:0] old;         // memory before an AMO, LR or SC
    logic [XLEN-1:0] value;       // load value, store data, or rd of an atomic
    int unsigned     attempt;     // 0, or the replayed retry of a failed SC
    int unsigned     commits;

    function string describe();
      string text;
      text = $sformatf("%s (trace record %0d, pc %h", mnemonic, index, pc);
      if (kind != "B") text = {text, $sformatf(", address %h, %0d bytes", addr, size)};
      if (attempt != 0) text = {text, $sformatf(", retry %0d", attempt)};
      return {text, ")"};
    endfunction

    function tnl_trace_record retry(int unsigned number);
      tnl_trace_record copy = new();
      copy.kind       = kind;
      copy.uop        = uop;
      copy.amo_op     = amo_op;
      copy.index      = index;
      copy.pc         = pc;
      copy.mnemonic   = mnemonic;
      copy.addr       = addr;
      copy.size       = size;
      copy.ext        = ext;
      copy.aq         = aq;
      copy.rl         = rl;
      copy.fence_pred = fence_pred;
      copy.fence_succ = fence_succ;
      copy.fence_tso  = fence_tso;
      copy.data       = data;
      copy.old        = old;
      copy.value      = value;
      copy.attempt    = number;
      return copy;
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
    int unsigned     end_counts[string];
    int unsigned     loads_compared;
    int unsigned     atomics_compared;
    int unsigned     fences_committed;
    int unsigned     sc_retries;
    int unsigned     mismatches;
    int unsigned     lines_compared;
    int unsigned     line_mismatches;
    bit              replay_done;

    // Failed SC whose younger ops are being flushed
    tnl_op           sc_failed_op;
    tnl_trace_record sc_failed_record;

    localparam int unsigned MISMATCHES_SHOWN = 20;
    localparam int unsigned FETCH_AHEAD      = 48;
    localparam int unsigned SC_RETRIES_MAX   = 16;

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
    function bit decode_atomic(tnl_trace_record record);
      string name;
      string width;
      if (record.mnemonic.len() < 4) return 1'b0;
      name  = record.mnemonic.substr(0, record.mnemonic.len() - 3);
      width = record.mnemonic.substr(record.mnemonic.len() - 2, record.mnemonic.len() - 1);
      if (!((width == ".w" && record.size == 4) || (width == ".d" && record.size == 8))) return 1'b0;
      record.uop = UOP_AMO;
      case (name)
        "lr":      record.uop = UOP_LR;
        "sc":      record.uop = UOP_SC;
        "amoswap": record.amo_op = AMO_SWAP;
        "amoadd":  record.amo_op = AMO_ADD;
        "amoxor":  record.amo_op = AMO_XOR;
        "amoand":  record.amo_op = AMO_AND;
        "amoor":   record.amo_op = AMO_OR;
        "amomin":  record.amo_op = AMO_MIN;
        "amomax":  record.amo_op = AMO_MAX;
        "amominu": record.amo_op = AMO_MINU;
        "amomaxu": record.amo_op = AMO_MAXU;
        default:   return 1'b0;
      endcase
      case (record.ext)
        "-":     ;
        "aq":    record.aq = 1'b1;
        "rl":    record.rl = 1'b1;
        "aqrl": begin
          record.aq = 1'b1;
          record.rl = 1'b1;
        end
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    function bit decode_set(string text, output logic [3:0] set);
      set = '0;
      if (text == "-") return 1'b1;
      foreach (text[i]) begin
        case (text[i])
          "i":     set[3] = 1'b1;
          "o":     set[2] = 1'b1;
          "r":     set[1] = 1'b1;
          "w":     set[0] = 1'b1;
          default: return 1'b0;
        endcase
      end
      return 1'b1;
    endfunction

    // The interface has no op for FENCE.I, so it is issued as FENCE W,I and
    // the store buffer drains before any younger fetch
    function bit decode_fence(tnl_trace_record record, string pred, string succ);
      record.uop = UOP_FENCE;
      case (record.mnemonic)
        "fence.i": begin
          record.fence_pred = 4'b0001;
          record.fence_succ = 4'b1000;
          return pred == "-" && succ == "-";
        end
        "fence.tso": record.fence_tso = 1'b1;
        "fence":     ;
        default:     return 1'b0;
      endcase
      return decode_set(pred, record.fence_pred) && decode_set(succ, record.fence_succ);
    endfunction

    function bit read(string path);
      int              fd;
      string           text;
      string           kind;
      int unsigned     line_number = 0;
      int unsigned     counts[string];
      logic [XLEN-1:0] line_addr;
      logic [511:0]    data;
      int unsigned     instructions;
      int unsigned     end_loads;
      int unsigned     end_stores;
      int unsigned     end_atomics;
      int unsigned     end_fences;
      string           pred;
      string           succ;

      counts["L"] = 0;
      counts["S"] = 0;
      counts["A"] = 0;
      counts["B"] = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_fail($sformatf("trace file %s cannot be opened", path));
        return 1'b0;
      end

      while ($fgets(text, fd) != 0) begin
        tnl_trace_record record;
        bit              good;
        line_number++;
        if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
        if (end_seen) begin
          tb_fail($sformatf("%s:%0d: record after the end record", path, line_number));
          break;
        end
        record = new();
        good   = 1'b1;
        case (text[0])
          "I", "F": begin
            if ($sscanf(text, "%s %h %h", kind, line_addr, data) != 3 || line_addr[5:0] != 0) begin
              tb_fail($sformatf("%s:%0d: bad line record", path, line_number));
              break;
            end
            if (kind == "I") initial_lines[longint'(line_addr)] = data;
            else final_lines[longint'(line_addr)] = data;
            continue;
          end
          "L", "S": begin
            good = $sscanf(text, "%s %d %h %s %h %d %s %h", record.kind, record.index, record.pc, record.mnemonic,
                           record.addr, record.size, record.ext, record.value) == 8 &&
                   record.size inside {1, 2, 4, 8} && (record.kind == "S") == (record.ext == "-") &&
                   record.ext inside {"z", "s", "f", "-"};
            record.uop = (record.kind == "S") ? UOP_STORE : UOP_LOAD;
          end
          "A": begin
            good = $sscanf(text, "%s %d %h %s %h %d %s %h %h %h", record.kind, record.index, record.pc,
                           record.mnemonic, record.addr, record.size, record.ext, record.data, record.old,
                           record.value) == 10 && decode_atomic(record);
          end
          "B": begin
            good = $sscanf(text, "%s %d %h %s %s %s", record.kind, record.index, record.pc, record.mnemonic, pred,
                           succ) == 6 && decode_fence(record, pred, succ);
          end
          "E": begin
            if ($sscanf(text, "%s %d %d %d %d %d", kind, instructions, end_loads, end_stores, end_atomics,
                        end_fences) != 6) begin
              tb_fail($sformatf("%s:%0d: bad end record", path, line_number));
              break;
            end
            end_counts["L"] = end_loads;
            end_counts["S"] = end_stores;
            end_counts["A"] = end_atomics;
            end_counts["B"] = end_fences;
            end_seen = 1'b1;
            continue;
          end
          default: begin
            tb_fail($sformatf("%s:%0d: unknown record '%s'", path, line_number, text));
            break;
          end
        endcase
        if (!good || record.index != records.size()) begin
          tb_fail($sformatf("%s:%0d: bad %s record", path, line_number, record.kind));
          break;
        end
        counts[record.kind]++;
        records.push_back(record);
      end
      $fclose(fd);

      // A truncated file must not pass as a shorter program
      if (!failed && !end_seen) tb_fail($sformatf("%s has no end record", path));
      foreach (counts[kind_key]) begin
        if (failed) break;
        if (!end_counts.exists(kind_key) || counts[kind_key] != end_counts[kind_key]) begin
          tb_fail($sformatf("%s holds %0d %s records, its end record says %0d", path, counts[kind_key], kind_key,
                            end_counts[kind_key]));
        end
      end
      if (!failed && records.size() == 0) tb_fail($sformatf("%s holds no access", path));
      foreach (records[i]) begin
        if (failed) break;
        if (records[i].kind == "B") continue;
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
      string     label;
      case (record.size)
        1:       size = SIZE_1;
        2:       size = SIZE_2;
        4:       size = SIZE_4;
        default: size = SIZE_8;
      endcase
      label = $sformatf("%s pc %h", record.mnemonic, record.pc);
      case (record.uop)
        UOP_LOAD, UOP_STORE: begin
          op = env.core.new_op(record.uop == UOP_STORE, record.addr, size, record.ext == "s", record.ext == "f",
                               label);
        end
        UOP_FENCE: op = env.core.new_fence(record.fence_pred, record.fence_succ, record.fence_tso, label);
        default:   op = env.core.new_atomic(record.uop, record.addr, size, record.amo_op, record.aq, record.rl, label);
      endcase
      if (op.issues_data()) begin
        op.store_data    = (record.uop == UOP_STORE) ? record.value : record.data;
        op.fresh_data    = 1'b0;
        op.data_assigned = 1'b1;
      end
      by_program_index[op.program_index] = record;
      return op;
    endfunction

    // =========================================================================
    // Commit monitor
    // =========================================================================
    // The core model commits during its drive step, one time unit after the
    // edge, and samples results seven units later. Commits are checked after
    // the drive, and SC results after the sample, before the next commit.
    task monitor();
      tnl_op head[$];
      forever begin
        @(posedge env.vif.clk_i);
        head.delete();
        for (int i = 0; i < env.core.rob.size() && i < RETIRE_WIDTH; i++) head.push_back(env.core.rob[i]);
        #2;
        foreach (head[i]) if (head[i].committed) check_commit(head[i]);
        if (sc_failed_op != null) retry_sc();
        #7;
        watch_sc();
      end
    endtask

    function void mismatch(string message);
      mismatches++;
      tb_fail_late("trace value mismatch", message);
      if (mismatches > 1 && mismatches <= MISMATCHES_SHOWN) tb_info(message);
    endfunction

    function void check_commit(tnl_op op);
      tnl_trace_record record;
      if (!by_program_index.exists(op.program_index)) begin
        tb_fail($sformatf("%s committed, but it is not an op of the trace", op.describe()));
        return;
      end
      record = by_program_index[op.program_index];
      record.commits++;
      if (record.commits > 1) tb_fail($sformatf("%s committed a second time", record.describe()));
      case (record.uop)
        UOP_STORE: ;
        UOP_FENCE: fences_committed++;
        UOP_LOAD: begin
          loads_compared++;
          if (op.wb_data !== record.value) begin
            mismatch($sformatf("trace mismatch: %s returned %h, the simulator loaded %h", record.describe(),
                               op.wb_data, record.value));
          end
        end
        UOP_SC: begin
          // A passing simulator SC against a failing one here is a retry, see watch_sc
          atomics_compared++;
          if (op.wb_data == 0 && record.value != 0) begin
            mismatch($sformatf("trace mismatch: %s passed, the simulator's failed with %h", record.describe(),
                               record.value));
          end
        end
        default: begin
          atomics_compared++;
          if (op.wb_data !== record.value) begin
            mismatch($sformatf("trace mismatch: %s returned %h, the simulator returned %h (memory held %h)",
                               record.describe(), op.wb_data, record.value, record.old));
          end
        end
      endcase
    endfunction

    // =========================================================================
    // SC that fails where the simulator's passed
    // =========================================================================
    // The interface lets an SC fail after its window, a kill or a snoop to the
    // held line, where the simulator's passed. The program would branch back
    // to its LR, so the replay does the same: younger ops are flushed as a
    // mispredicted branch, and the records from the LR up to the SC are
    // issued again once the failed SC has committed.
    function void watch_sc();
      tnl_op           op;
      tnl_trace_record record;
      if (sc_failed_op != null || env.core.rob.size() == 0) return;
      op = env.core.rob[0];
      if (op.kind != UOP_SC || !op.wb_valid || op.wb_data == 0 || op.killed) return;
      if (!by_program_index.exists(op.program_index)) return;
      record = by_program_index[op.program_index];
      if (record.value != 0) return;
      sc_failed_op             = op;
      sc_failed_record         = record;
      env.core.hold_dispatch   = 1'b1;
      if (env.core.rob.size() > 1) env.core.directed_flush = env.core.rob[1];
      tb_trace($sformatf("trace: %s failed, the simulator's passed, flushing younger ops", record.describe()));
    endfunction

    function void retry_sc();
      tnl_trace_record segment[$];
      int              first;
      if (sc_failed_op.killed) begin
        sc_failed_op           = null;
        env.core.hold_dispatch = 1'b0;
        return;
      end
      if (!sc_failed_op.committed) return;

      first = -1;
      for (int i = int'(sc_failed_record.index) - 1; i >= 0; i--) begin
        if (records[i].uop == UOP_LR) begin
          first = i;
          break;
        end
      end
      if (first < 0) begin
        tb_fail($sformatf("%s passed in the simulator with no LR before it", sc_failed_record.describe()));
      end else if (sc_failed_record.attempt >= SC_RETRIES_MAX) begin
        tb_fail($sformatf("%s failed %0d times in a row, the simulator's passed", sc_failed_record.describe(),
                          sc_failed_record.attempt + 1));
      end else begin
        for (int i = first; i <= int'(sc_failed_record.index); i++) begin
          segment.push_back(records[i].retry(sc_failed_record.attempt + 1));
        end
        for (int i = segment.size() - 1; i >= 0; i--) env.core.fetch_queue.push_front(make_op(segment[i]));
        sc_retries++;
      end
      sc_failed_op           = null;
      env.core.hold_dispatch = 1'b0;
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
      string counts;
      counts = $sformatf("%0d records, %0d loads compared, %0d atomics compared, %0d fences, %0d SC retries",
                         records.size(), loads_compared, atomics_compared, fences_committed, sc_retries);
      $display("MEASURE trace replay %s (%s): %s, %0d mismatches, %0d of %0d final lines differ%s", program_name,
               run_label, counts, mismatches, line_mismatches, lines_compared,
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
