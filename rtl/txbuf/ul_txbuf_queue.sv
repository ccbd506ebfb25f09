// TX frame record queues

module ul_txbuf_queue
  import ul_pkg::*;
#(
    parameter int unsigned LINK_W = 18,
    parameter int unsigned CLASS_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Enqueue of a whole record
    input  logic                        enq_valid,
    input  logic      [    CLASS_W-1:0] enq_class,
    input  tx_frame_t                   enq_frame,
    input  logic      [     LINK_W-1:0] enq_link,
    output logic      [NUM_CLASSES-1:0] enq_space,

    // Internal head records, valid for the cycle of the command
    output tx_frame_t                   cur_frame[NUM_CLASSES],
    output logic      [     LINK_W-1:0] cur_link [NUM_CLASSES],
    output logic      [NUM_CLASSES-1:0] cur_full,

    // Release or discard of a head
    input logic               pop_valid,
    input logic [CLASS_W-1:0] pop_class,

    // Heads shown to the scheduler
    output logic     [NUM_CLASSES-1:0] head_valid,
    output tx_head_t                   head      [NUM_CLASSES]
);

  localparam int unsigned PTR_W = $clog2(CLASS_DEPTH);
  localparam int unsigned COUNT_W = $clog2(CLASS_DEPTH + 1);
  localparam int unsigned ADDR_W = CLASS_W + PTR_W;
  localparam int unsigned FRAME_W = $bits(tx_frame_t);
  localparam int unsigned REC_W = FRAME_W + LINK_W;
  localparam int unsigned MACSEC_FIXED_BYTES = FCS_BYTES + SECTAG_BYTES + ICV_BYTES +
      PREAMBLE_BYTES + GAP_BYTES;
  localparam int unsigned PLAIN_FIXED_BYTES = FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES;

  logic      [      PTR_W-1:0] write_ptr         [NUM_CLASSES];
  logic      [      PTR_W-1:0] read_ptr          [NUM_CLASSES];
  logic      [    COUNT_W-1:0] count             [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] refill_busy;
  logic      [NUM_CLASSES-1:0] pop_mask;
  logic      [NUM_CLASSES-1:0] enq_mask;
  logic      [NUM_CLASSES-1:0] bypass;
  logic      [NUM_CLASSES-1:0] want_refill;
  logic      [NUM_CLASSES-1:0] refill_grant;
  logic                        refill_issue;
  logic      [    CLASS_W-1:0] refill_class;
  logic                        refill_back;
  logic      [    CLASS_W-1:0] refill_back_class;
  logic                        ram_wr_en;
  logic      [     ADDR_W-1:0] ram_wr_addr;
  logic      [      REC_W-1:0] ram_wr_data;
  logic      [     ADDR_W-1:0] ram_rd_addr;
  logic      [      REC_W-1:0] ram_rd_data;
  tx_frame_t                   ram_rd_frame;
  logic      [     LINK_W-1:0] ram_rd_link;

  // Decode commands
  always_comb begin
    pop_mask = '0;
    enq_mask = '0;
    if (pop_valid) begin
      pop_mask[pop_class] = 1'b1;
    end
    if (enq_valid) begin
      enq_mask[enq_class] = 1'b1;
    end
  end

  // Space per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_space
    assign enq_space[c] = (count[c] != COUNT_W'(CLASS_DEPTH)) && !clear;
  end

  // Bypass into an empty head, else queue in the record RAM
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bypass[c] = enq_mask[c] && (count[c] == '0) && !refill_busy[c] &&
          (!cur_full[c] || pop_mask[c]);
      want_refill[c] = (count[c] != '0) && !refill_busy[c] && (!cur_full[c] || pop_mask[c]);
    end
  end

  // Pick one refill per cycle, highest class first
  always_comb begin
    refill_grant = '0;
    refill_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (want_refill[c]) begin
        refill_grant = '0;
        refill_grant[c] = 1'b1;
        refill_class = CLASS_W'(c);
      end
    end
  end

  assign refill_issue = |refill_grant;
  assign ram_rd_addr  = {refill_class, read_ptr[refill_class]};
  assign ram_wr_en    = enq_valid && !bypass[enq_class] && !clear;
  assign ram_wr_addr  = {enq_class, write_ptr[enq_class]};
  assign ram_wr_data  = {enq_frame, enq_link};

  ul_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(NUM_CLASSES * CLASS_DEPTH)
  ) u_records (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (refill_issue),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  assign ram_rd_frame = ram_rd_data[REC_W-1-:FRAME_W];
  assign ram_rd_link  = ram_rd_data[LINK_W-1:0];

  // Track pointers, counts and refills in flight
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        write_ptr[c] <= '0;
        read_ptr[c]  <= '0;
        count[c]     <= '0;
      end
      refill_busy       <= '0;
      refill_back       <= 1'b0;
      refill_back_class <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (ram_wr_en && enq_mask[c]) begin
          write_ptr[c] <= write_ptr[c] + 1'b1;
        end
        if (refill_grant[c]) begin
          read_ptr[c] <= read_ptr[c] + 1'b1;
        end
        count[c] <= count[c] + COUNT_W'(ram_wr_en && enq_mask[c]) - COUNT_W'(refill_grant[c]);
      end
      refill_busy       <= refill_grant;
      refill_back       <= refill_issue;
      refill_back_class <= refill_class;
    end
  end

  // Load heads from the bypass or the RAM
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_full <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (bypass[c] || (refill_back && refill_back_class == CLASS_W'(c))) begin
          cur_full[c] <= 1'b1;
        end else if (pop_mask[c]) begin
          cur_full[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (bypass[c]) begin
        cur_frame[c] <= enq_frame;
        cur_link[c]  <= enq_link;
      end else if (refill_back && refill_back_class == CLASS_W'(c)) begin
        cur_frame[c] <= ram_rd_frame;
        cur_link[c]  <= ram_rd_link;
      end
    end
  end

  // Show heads with the wire length of the SecTAG without an SCI
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid <= '0;
    end else begin
      head_valid <= cur_full & ~pop_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head[c].frame <= cur_frame[c];
      if (cur_frame[c].macsec) begin
        head[c].wire_len <= WIRE_LEN_W'(cur_frame[c].frame_len) + WIRE_LEN_W'(MACSEC_FIXED_BYTES);
      end else begin
        head[c].wire_len <= WIRE_LEN_W'(cur_frame[c].frame_len) + WIRE_LEN_W'(PLAIN_FIXED_BYTES);
      end
    end
  end

endmodule
