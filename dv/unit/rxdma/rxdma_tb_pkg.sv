// Receive DMA testbench shared state

package rxdma_tb_pkg;
  import ul_pkg::*;

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // Host memory, byte by byte
  logic [7:0] memory[addr_t];
  longint written_cycle[addr_t];
  longint acked_cycle[addr_t];
  bit errored[addr_t];

  // Memory model knobs
  int aw_stall_percent = 10;
  int w_stall_percent = 10;
  int ar_stall_percent = 10;
  int r_gap_percent = 10;
  int latency_min = 78;
  int latency_max = 390;
  int last_beat_stall = 0;
  int error_percent = 0;
  addr_t error_low = '0;
  addr_t error_high = '0;

  longint cycle = 0;

  function automatic logic [7:0] read_byte(addr_t address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  function automatic void write_byte(addr_t address, logic [7:0] value);
    memory[address] = value;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // One frame as the source sent it
  class frame_c;
    int            id;
    int            ring;
    bit            expect_drop;
    rx_rec_t       rec;
    logic    [7:0] data        [];
    longint        sent_cycle;
  endclass

endpackage
