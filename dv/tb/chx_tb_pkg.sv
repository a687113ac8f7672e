// Testbench shared state and transactions

package chx_tb_pkg;

  import chx_pkg::*;

  // Cycle count, advanced by the top at every rising edge
  longint cycle;

  int error_count;
  int error_limit = 50;

  // Print out of line. Verilator copies an inlined body into every call site, and the tests
  // call these hundreds of times, which made the testbench take far longer to compile.
  function automatic void print_error(input int count, input int limit, input longint now,
                                      input string message);
    /*verilator no_inline_task*/
    if (count <= limit) $error("%0d: %s", now, message);
    if (count == limit) begin
      $display("%0d errors, stopping", count);
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic void print_info(input longint now, input string message);
    /*verilator no_inline_task*/
    $display("[%0d] %s", now, message);
  endfunction

  // Stop the run once the error limit is reached, since later errors are mostly echoes
  function automatic void tb_error(input string message);
    error_count++;
    print_error(error_count, error_limit, cycle, message);
  endfunction

  function automatic void tb_info(input string message);
    print_info(cycle, message);
  endfunction

  // One AXI burst as issued by the master
  class axi_burst;
    bit is_write;
    axi_id_t id;
    addr_t addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    bit lock;
    bit expect_error;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    int handle[$];
    longint issue_cycle;
    longint accept_cycle;
    longint done_cycle;
    int beats_done;
    logic [AXI_DATA_W-1:0] rdata[$];
    logic [1:0] resp[$];

    // Take the ID and address wide and narrow them here. Verilator 5.052 passes a cast such as
    // axi_id_t'($urandom) to a class method without dropping the upper bits, so a narrow
    // argument would keep an ID above 63 that never matches the ID seen on the port.
    function new(bit is_write, longint unsigned id, longint unsigned addr, int unsigned len,
                 int unsigned size, logic [1:0] burst);
      this.is_write = is_write;
      this.id = axi_id_t'(id);
      this.addr = addr_t'(addr);
      this.len = len;
      this.size = size;
      this.burst = burst;
      this.expect_error = burst == AXI_BURST_FIXED || (len > 0 && size != 6);
    endfunction

    // Byte address of beat n, by the AXI burst rules
    function automatic addr_t beat_addr(int unsigned beat);
      addr_t bytes = addr_t'(1) << size;
      addr_t aligned = (addr / bytes) * bytes;
      addr_t total = bytes * (len + 1);
      addr_t wrap_base;
      if (beat == 0 || burst == AXI_BURST_FIXED) return addr;
      if (burst == AXI_BURST_WRAP) begin
        wrap_base = (addr / total) * total;
        return wrap_base + ((aligned + beat * bytes - wrap_base) % total);
      end
      return aligned + beat * bytes;
    endfunction

    // Bytes of the line that beat n covers
    function automatic longint beat_mask(int unsigned beat);
      addr_t address = beat_addr(beat);
      int unsigned bytes = 1 << size;
      int unsigned first = int'(address[5:0]) & ~(bytes - 1);
      longint mask = 0;
      for (int unsigned b = 0; b < bytes; b++) mask[first+b] = 1'b1;
      return mask;
    endfunction
  endclass

endpackage
