// Gate-list engine checker

module ul_txsched_gcl_chk
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_CLASSES-1:0] gate_open,
    input logic                   settling,
    input logic                   settle,
    input logic                   stepped,
    input logic                   running,
    input logic                   swap,
    input logic                   build_busy,
    input logic                   build_wr_en,
    input logic                   search_start,
    input logic                   search_busy,
    input logic                   loading,
    input logic [GCL_INDEX_W-1:0] index,
    input logic [  GCL_INDEX_W:0] exec_len,
    input logic                   oper_rd_req,
    input logic                   oper_rd_valid,
    input logic                   ev_cancel,
    input logic                   known,
    input logic                   unknown,
    input logic                   queued,
    input logic [  FLAT_NS_W-1:0] ahead,
    input logic [  FLAT_NS_W-1:0] entry_end,
    input logic [  FLAT_NS_W-1:0] cycle_start,
    input logic [  FLAT_NS_W-1:0] cycle_end,
    input logic                   arm,
    input logic                   sync_idle,
    input logic                   wrap_due,
    input logic                   advance_due,
    input logic                   final_cycle,
    input logic                   upset,
    input logic                   build_start,
    input logic                   refuse
);

  localparam int unsigned OPER_READ_LIMIT = 3;

  // Longest time settling is high after a step: the search, the wait for the restart boundary
  // at -1000 ppm, the catch-up and the pipeline flush
  localparam int unsigned GCL_SETTLE_CYCLES = 384;
  localparam int unsigned UPSET_CYCLES = 5;

  int unsigned settle_cycles;
  int unsigned build_cycles;
  int unsigned upset_age;
  logic [FLAT_NS_W-1:0] ahead_prev;
  logic [FLAT_NS_W-1:0] entry_begin;
  logic [FLAT_NS_W-1:0] entry_finish;
  logic entry_passed;
  logic cycle_passed;
  logic short_entry;
  logic short_cycle;
  logic late_advance;
  logic late_wrap;
  logic excused;
  logic behind;

  // Count from the step until settling ends
  always_ff @(posedge clk) begin
    if (!rst_n || stepped) begin
      settle_cycles <= 0;
    end else if (settling) begin
      settle_cycles <= settle_cycles + 1;
    end
  end

  a_settling_closed :
  assert property (@(posedge clk) disable iff (!rst_n) settling |-> (gate_open == '0));

  a_settle_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) settle_cycles < GCL_SETTLE_CYCLES);

  // Track the start of the entry in force and the age of the last disturbance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_prev  <= '0;
      entry_begin <= '0;
      upset_age   <= UPSET_CYCLES;
    end else begin
      ahead_prev <= ahead;
      if (loading) begin
        entry_begin <= (index == '0) ? cycle_start : entry_end;
      end
      if (upset) begin
        upset_age <= 0;
      end else if (upset_age < UPSET_CYCLES) begin
        upset_age <= upset_age + 1;
      end
    end
  end

  assign entry_finish = not_before(cycle_end, entry_end) ? entry_end : cycle_end;
  assign short_entry = (entry_finish - entry_begin) < FLAT_NS_W'(GCL_MIN_ENTRY_NS);
  assign short_cycle = (cycle_end - cycle_start) < FLAT_NS_W'(GCL_MIN_CYCLE_NS);

  // The engine takes an entry end or a cycle end in the first cycle that time ahead reaches it,
  // so its outputs are GCL_DELAY cycles behind, unless an entry or cycle is too short to follow
  assign entry_passed = not_before(ahead_prev, entry_end);
  assign cycle_passed = not_before(ahead_prev, cycle_end);
  assign late_advance = arm && sync_idle && !stepped && advance_due && !wrap_due && entry_passed;
  assign late_wrap = arm && sync_idle && !stepped && wrap_due && cycle_passed;

  // A commit refuses lists with shorter entries or cycles, so only the last cycle of a list that a
  // change cuts short can hold them
  assign excused = (final_cycle && (short_entry || short_cycle)) || (upset_age < UPSET_CYCLES) ||
      settle;

  // Remember an excused lag until the engine has caught up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind <= 1'b0;
    end else if (upset || ((late_advance || late_wrap) && excused) || !sync_idle) begin
      behind <= 1'b1;
    end else if (arm && !wrap_due && !advance_due) begin
      behind <= 1'b0;
    end
  end

  a_delay_advance :
  assert property (@(posedge clk) disable iff (!rst_n) late_advance |-> (excused || behind));

  a_delay_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) late_wrap |-> (excused || behind));

  // The pending bank is never swapped in while it is written
  a_no_swap_while_building :
  assert property (@(posedge clk) disable iff (!rst_n) (build_busy || build_wr_en) |-> !swap);

  a_search_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) search_start |-> !search_busy);

  a_load_in_list :
  assert property (@(posedge clk) disable iff (!rst_n)
                   loading |-> (running && ({1'b0, index} < exec_len)));

  a_oper_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   oper_rd_req |-> ##[1:OPER_READ_LIMIT] oper_rd_valid);

  a_oper_read_unsolicited :
  assert property (@(posedge clk) disable iff (!rst_n) oper_rd_valid |-> $past(
      oper_rd_req, 1
  ) || $past(
      oper_rd_req, 2
  ) || $past(
      oper_rd_req, 3
  ));

  // Every check ends in a fixed cycle, so the build must be done before it
  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      build_cycles <= 0;
    end else if (build_busy) begin
      build_cycles <= build_cycles + 1;
    end
  end

  a_build_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) build_busy |-> build_cycles < GCL_CHECK_CYCLES - 1);

  a_refuse_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |=> !refuse);

  a_refuse_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |-> (unknown && !known && !build_busy));

  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cancel |=> !ev_cancel);

  // A queued commit waits only for the swap of a locked change
  a_queued_starts :
  assert property (@(posedge clk) disable iff (!rst_n) (queued && !known) |=> !queued);

  a_change_state_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !(known && unknown && !queued));

endmodule
