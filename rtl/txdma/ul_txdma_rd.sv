// TX read issue, IDs and response steering

module ul_txdma_rd
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic issue_enable,

    // Prefetch requests
    input  logic                        pf_valid,
    input  logic [      AXI_ADDR_W-1:0] pf_addr,
    input  logic [PF_ENTRY_COUNT_W-1:0] pf_entries,
    input  logic [      PF_BLOCK_W-1:0] pf_block,
    input  logic                        pf_urgent,
    output logic                        pf_accept,

    // Data reads and data-free steps
    input  logic                    step_valid,
    input  logic   [AXI_ADDR_W-1:0] step_addr,
    // Reads carry no kind, inline length, discard flag or staging base yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  order_t                  step,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    step_ready,

    // AXI read channels
    output logic                  ar_valid,
    output logic [  DMA_ID_W-1:0] ar_id,
    output logic [AXI_ADDR_W-1:0] ar_addr,
    output logic [ AXI_LEN_W-1:0] ar_len,
    input  logic                  ar_ready,
    input  logic                  r_valid,
    // The arbiter returns only TX IDs here, so the top bit carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  DMA_ID_W-1:0] r_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AXI_DATA_W-1:0] r_data,
    input  logic [           1:0] r_resp,
    input  logic                  r_last,
    output logic                  r_ready,

    // Prefetch completion and store writes
    output logic                  fill_valid,
    output logic [PF_BLOCK_W-1:0] fill_block,
    output logic                  fail_valid,
    output logic [PF_BLOCK_W-1:0] fail_block,
    output logic [PF_ENTRY_W-1:0] fail_slot,
    output logic                  pf_wr_en,
    output logic [ PF_ADDR_W-1:0] pf_wr_addr,
    output logic [AXI_DATA_W-1:0] pf_wr_data,

    // Staging writes
    output logic                    stage_wr_en,
    output logic [STAGE_ADDR_W-1:0] stage_wr_addr,
    output logic [  AXI_DATA_W-1:0] stage_wr_data,

    // Oldest step for the drain
    output logic                      order_valid,
    output order_t                    order_head,
    output logic   [BEAT_COUNT_W-1:0] order_received,
    output logic                      order_error,
    output logic                      order_frame_ready,
    input  logic                      order_pop,
    input  logic                      stage_release,

    output logic bus_error,
    output logic outstanding
);

  localparam int unsigned ORDER_COUNT_W = ORDER_W + 1;
  localparam int unsigned BEAT_INDEX_W = 4;
  localparam int unsigned DATA_IDS_KEPT = 4;
  // Every frame holds at least one step, so the order queue bounds the frames in flight
  localparam int unsigned FRAME_TAGS = ORDER_DEPTH;
  localparam int unsigned FRAME_TAG_W = ORDER_W;
  localparam int unsigned FRAME_READS_W = 5;

  // AR register
  logic                       ar_valid_q;
  logic   [    READ_ID_W-1:0] ar_id_q;
  logic   [   AXI_ADDR_W-1:0] ar_addr_q;
  logic   [    AXI_LEN_W-1:0] ar_len_q;

  // ID table
  logic   [  TX_READ_IDS-1:0] id_free;
  logic   [  TX_READ_IDS-1:0] id_prefetch;
  logic   [      ORDER_W-1:0] id_slot      [TX_READ_IDS];
  logic   [ STAGE_ADDR_W-1:0] id_stage     [TX_READ_IDS];
  logic   [ BEAT_INDEX_W-1:0] id_beat      [TX_READ_IDS];
  logic   [  TX_READ_IDS-1:0] id_error;

  // Order queue
  order_t                     order_mem    [ORDER_DEPTH];
  logic   [ BEAT_COUNT_W-1:0] order_recv   [ORDER_DEPTH];
  logic   [  ORDER_DEPTH-1:0] order_err;
  logic   [      ORDER_W-1:0] order_wr;
  logic   [      ORDER_W-1:0] order_rd;
  logic   [ORDER_COUNT_W-1:0] order_count;

  // Reads still open per frame
  logic   [  FRAME_TAG_W-1:0] id_tag       [TX_READ_IDS];
  logic   [  FRAME_TAG_W-1:0] issue_tag;
  logic   [  FRAME_TAG_W-1:0] drain_tag;
  logic   [FRAME_READS_W-1:0] frame_reads  [ FRAME_TAGS];
  logic   [   FRAME_TAGS-1:0] frame_closed;
  logic                       read_done;

  // Staging space
  logic   [ STAGE_ADDR_W-1:0] stage_alloc;
  logic   [STAGE_LEVEL_W-1:0] stage_used;

  // Registered R beat
  logic                       r1_valid;
  logic   [    READ_ID_W-1:0] r1_id;
  logic   [   AXI_DATA_W-1:0] r1_data;
  logic                       r1_error;
  logic                       r1_last;

  logic                       load_ok;
  logic   [       PACE_W-1:0] pace_credit;
  logic   [ BEAT_COUNT_W-1:0] grant_beats;
  logic                       ids_spare;
  logic                       data_pending;
  logic                       id_found;
  logic   [    READ_ID_W-1:0] free_id;
  logic                       order_room;
  logic                       data_want;
  logic                       pf_want;
  logic                       grant_data;
  logic                       grant_pf;
  logic                       prefer_pf;
  logic                       order_push;
  logic   [STAGE_LEVEL_W-1:0] stage_take;

  // Pick the lowest free ID
  always_comb begin
    id_found = 1'b0;
    free_id  = '0;
    for (int i = TX_READ_IDS - 1; i >= 0; i--) begin
      if (id_free[i]) begin
        id_found = 1'b1;
        free_id  = READ_ID_W'(i);
      end
    end
  end

  // Arbitrate prefetch and data reads
  assign load_ok = issue_enable && id_found && (!ar_valid_q || ar_ready) && !pace_credit[PACE_W-1];

  // Pace reads to the R channel rate. Reads issued faster than their beats can return wait in
  // the memory for the R channel while they hold their IDs, so a burst of reads would cost IDs
  // without bringing its data any sooner.
  assign grant_beats = grant_pf ? BEAT_COUNT_W'({pf_entries, 2'b00}) : grant_data ? step.beats : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pace_credit <= PACE_W'(PACE_BURST);
    end else begin
      logic [PACE_W-1:0] earned;
      earned = (pace_credit == PACE_W'(PACE_BURST)) ? pace_credit : pace_credit + 1'b1;
      pace_credit <= earned - PACE_W'(grant_beats);
    end
  end

  // Keep the last few IDs for data reads while a data read is waiting, because prefetch
  // reads can otherwise fill every ID and hold up the frames already admitted
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ids_spare <= 1'b1;
    end else begin
      logic [READ_ID_W:0] free_ids;
      free_ids = '0;
      for (int i = 0; i < TX_READ_IDS; i++) begin
        free_ids = free_ids + (READ_ID_W + 1)'(id_free[i]);
      end
      ids_spare <= (free_ids > (READ_ID_W + 1)'(DATA_IDS_KEPT));
    end
  end

  assign data_pending = step_valid;
  assign order_room = (order_count != ORDER_COUNT_W'(ORDER_DEPTH));
  assign data_want = step_valid && order_room
                   && ((STAGE_LEVEL_W'(STAGE_DEPTH) - stage_used) >= STAGE_LEVEL_W'(step.beats));
  // Give data reads the IDs first, except to a ring close to running dry, which alternates with
  // them so that its class does not stop.
  assign pf_want = pf_valid && (pf_urgent || ((ids_spare || !data_pending) && !data_want));
  assign grant_data = load_ok && data_want && (!pf_want || !prefer_pf);
  assign grant_pf = load_ok && pf_want && !grant_data;

  assign pf_accept = grant_pf;
  assign step_ready = grant_data;
  assign order_push = grant_data;
  assign stage_take = grant_data ? STAGE_LEVEL_W'(step.beats) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prefer_pf <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else begin
      if (grant_pf) begin
        prefer_pf <= 1'b0;
      end else if (grant_data) begin
        prefer_pf <= 1'b1;
      end
      if (ar_valid_q && ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (grant_pf || grant_data) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= free_id;
        ar_addr_q <= grant_pf ? pf_addr : step_addr;
        ar_len_q <= grant_pf ? AXI_LEN_W'({pf_entries, 2'b00} - 1'b1)
                             : AXI_LEN_W'(step.beats - 1'b1);
      end
    end
  end

  assign ar_valid = ar_valid_q;
  assign ar_id = DMA_ID_W'(ar_id_q);
  assign ar_addr = ar_addr_q;
  assign ar_len = ar_len_q;

  // Hold the R ready low through the hard reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= 1'b1;
    end
  end

  // Register the R beat
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= r_valid && r_ready;
    end
  end

  always_ff @(posedge clk) begin
    r1_id <= r_id[READ_ID_W-1:0];
    r1_data <= r_data;
    r1_error <= (r_resp != AXI_RESP_OKAY) && (r_resp != AXI_RESP_EXOKAY);
    r1_last <= r_last;
  end

  // Steer the beat to its store
  assign pf_wr_en = r1_valid && id_prefetch[r1_id];
  assign pf_wr_addr = {id_slot[r1_id][PF_BLOCK_W-1:0], id_beat[r1_id]};
  assign pf_wr_data = r1_data;
  assign stage_wr_en = r1_valid && !id_prefetch[r1_id];
  assign stage_wr_addr = id_stage[r1_id];
  assign stage_wr_data = r1_data;

  assign fill_valid = r1_valid && r1_last && id_prefetch[r1_id];
  assign fill_block = id_slot[r1_id][PF_BLOCK_W-1:0];
  assign fail_valid = r1_valid && r1_error && id_prefetch[r1_id];
  assign fail_block = id_slot[r1_id][PF_BLOCK_W-1:0];
  assign fail_slot = id_beat[r1_id][BEAT_INDEX_W-1:BEAT_IN_ENTRY_W];
  assign bus_error = r1_valid && r1_last && (id_error[r1_id] || r1_error);

  // Track IDs
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      id_free  <= '1;
      id_error <= '0;
    end else begin
      if (r1_valid) begin
        id_error[r1_id] <= id_error[r1_id] || r1_error;
        if (r1_last) begin
          id_free[r1_id] <= 1'b1;
        end
      end
      if (grant_pf || grant_data) begin
        id_free[free_id]  <= 1'b0;
        id_error[free_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    // Count the staging address with the beat, to keep an adder off the RAM address pins
    if (r1_valid) begin
      id_beat[r1_id]  <= id_beat[r1_id] + 1'b1;
      id_stage[r1_id] <= id_stage[r1_id] + 1'b1;
    end
    if (grant_pf || grant_data) begin
      id_prefetch[free_id] <= grant_pf;
      id_slot[free_id] <= grant_pf ? ORDER_W'(pf_block) : order_wr;
      id_stage[free_id] <= stage_alloc;
      id_beat[free_id] <= '0;
      id_tag[free_id] <= issue_tag;
    end
  end

  // Count the open reads of each frame, so the drain starts a frame only when all its data is
  // in staging and never stalls in the middle of it
  assign read_done = r1_valid && r1_last && !id_prefetch[r1_id];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_tag <= '0;
      drain_tag <= '0;
      frame_closed <= '0;
      for (int t = 0; t < FRAME_TAGS; t++) begin
        frame_reads[t] <= '0;
      end
    end else begin
      for (int t = 0; t < FRAME_TAGS; t++) begin
        logic opened;
        logic closed;
        opened = grant_data && (issue_tag == FRAME_TAG_W'(t));
        closed = read_done && (id_tag[r1_id] == FRAME_TAG_W'(t));
        if (opened && !closed) begin
          frame_reads[t] <= frame_reads[t] + 1'b1;
        end else if (closed && !opened) begin
          frame_reads[t] <= frame_reads[t] - 1'b1;
        end
      end
      if (grant_data && step.frame_last) begin
        frame_closed[issue_tag] <= 1'b1;
        issue_tag <= issue_tag + 1'b1;
      end
      if (order_pop && order_head.frame_last) begin
        frame_closed[drain_tag] <= 1'b0;
        drain_tag <= drain_tag + 1'b1;
      end
    end
  end

  assign order_frame_ready = frame_closed[drain_tag] && (frame_reads[drain_tag] == '0);

  // Keep steps in issue order
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
      order_err <= '0;
      stage_alloc <= '0;
      stage_used <= '0;
      for (int s = 0; s < ORDER_DEPTH; s++) begin
        order_recv[s] <= '0;
      end
    end else begin
      if (order_push) begin
        order_wr <= order_wr + 1'b1;
        order_recv[order_wr] <= '0;
        order_err[order_wr] <= 1'b0;
      end
      if (order_pop) begin
        order_rd <= order_rd + 1'b1;
      end
      if (order_push && !order_pop) begin
        order_count <= order_count + 1'b1;
      end else if (!order_push && order_pop) begin
        order_count <= order_count - 1'b1;
      end
      if (r1_valid && !id_prefetch[r1_id]) begin
        order_recv[id_slot[r1_id]] <= order_recv[id_slot[r1_id]] + 1'b1;
        if (r1_error) begin
          order_err[id_slot[r1_id]] <= 1'b1;
        end
      end
      stage_alloc <= stage_alloc + STAGE_ADDR_W'(stage_take);
      stage_used  <= stage_used + stage_take - STAGE_LEVEL_W'(stage_release);
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_mem[order_wr] <= '{
          kind: ORDER_READ,
          beats: step.beats,
          first_offset: step.first_offset,
          last_byte: step.last_byte,
          buf_first: step.buf_first,
          buf_last: step.buf_last,
          frame_last: step.frame_last,
          inline_bytes: '0,
          discard: 1'b0
      };
    end
  end

  assign order_valid = (order_count != '0);
  assign order_head = order_mem[order_rd];
  assign order_received = order_recv[order_rd];
  assign order_error = order_err[order_rd];

  assign outstanding = ar_valid_q || (id_free != '1);

endmodule
