// =============================================================================
// tnl_io_device.svh : uncached device behind the L2 home
// =============================================================================

class tnl_io_access;
  int unsigned        port;
  bit                 write;
  int unsigned        id;
  logic [PA_BITS-1:0] addr;
  mem_size_e          size;
  logic [7:0]         mask;
  logic [XLEN-1:0]    data;    // bytes in place: written, or returned by a read
  bit                 error;
  longint             cycle;
  longint             answer_cycle = -1;

  function string describe();
    return $sformatf("%s addr %h size %0d mask %h data %h in cycle %0d", choose(write, "WriteNoSnoop", "ReadNoSnoop"),
                     addr, 1 << size, mask, data, cycle);
  endfunction
endclass

// A read returns the stored bytes and then advances each of them by 8'h11,
// so a repeated read returns other data than the first
class tnl_io_device;
  logic [7:0]      storage[longint unsigned];
  tnl_io_access    log[$];
  int unsigned     reads;
  int unsigned     writes;

  // Refusals: the next write or read of a port is answered with error, and
  // writes at random in per mille
  bit              refuse_next_write[MAX_HARTS];
  bit              refuse_next_read[MAX_HARTS];
  int unsigned     write_error_rate;
  int unsigned     writes_refused;

  function logic [7:0] read_byte(logic [PA_BITS-1:0] paddr);
    longint unsigned key = longint'(paddr);
    if (!storage.exists(key)) storage[key] = init_byte(paddr) ^ 8'h5a;
    return storage[key];
  endfunction

  function tnl_io_access access(int unsigned port, l2_req_t request);
    tnl_io_access entry = new();
    logic [PA_BITS-1:0] word = {request.addr[PA_BITS-1:3], 3'b000};
    entry.port  = port;
    entry.write = (request.op == REQ_WRITE_NOSNOOP);
    entry.id    = request.id;
    entry.addr  = request.addr;
    entry.size  = request.size;
    entry.mask  = request.mask;
    entry.cycle = cycle;
    entry.data  = '0;
    if (entry.write) begin
      entry.data  = request.data;
      entry.error = refuse_next_write[port] || (write_error_rate != 0 && chance(write_error_rate));
      refuse_next_write[port] = 1'b0;
      if (entry.error) writes_refused++;
      if (!entry.error) begin
        for (int k = 0; k < 8; k++) if (request.mask[k]) storage[longint'(word + k)] = request.data[8*k+:8];
      end
      writes++;
    end else begin
      entry.error = refuse_next_read[port];
      refuse_next_read[port] = 1'b0;
      for (int k = 0; k < 8; k++) begin
        if (request.mask[k]) begin
          entry.data[8*k+:8] = read_byte(word + k);
          storage[longint'(word + k)] = read_byte(word + k) + 8'h11;
        end
      end
      reads++;
    end
    log.push_back(entry);
    return entry;
  endfunction

  function void reset();
    foreach (refuse_next_write[p]) refuse_next_write[p] = 1'b0;
    foreach (refuse_next_read[p]) refuse_next_read[p] = 1'b0;
  endfunction
endclass
