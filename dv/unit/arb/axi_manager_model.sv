// Random AXI4 manager standing in for one DMA

module axi_manager_model
  import ul_pkg::*;
#(
    parameter logic SOURCE = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
           ul_axi_if.manager axi,
    input  int               writes,
    input  int               reads,
    input  int               stall_percent,
    output logic             done,
    output int unsigned      errors
);

  localparam int unsigned IDS = 2 ** DMA_ID_W;

  typedef struct {
    int unsigned number;
    int unsigned len;
  } burst_t;

  burst_t      w_pending  [  $];
  int unsigned b_expected [IDS] [$];
  burst_t      r_expected [IDS] [$];
  int unsigned r_beat     [IDS];
  int unsigned aw_issued;
  int unsigned ar_issued;
  int unsigned b_received;
  int unsigned r_received;
  int unsigned w_beat;
  bit          w_active;
  burst_t      w_burst;

  function automatic logic [AXI_ADDR_W-1:0] write_addr(int unsigned number);
    return {3'b0, SOURCE, 1'b0, 23'(number), 12'h000};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] read_addr(int unsigned number);
    return {3'b0, SOURCE, 1'b1, 23'(number), 12'h000};
  endfunction

  function automatic bit go();
    return $urandom_range(99) >= stall_percent;
  endfunction

  // Issue write addresses, holding each until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.aw_valid <= 1'b0;
      axi.aw_id    <= '0;
      axi.aw_addr  <= '0;
      axi.aw_len   <= '0;
      aw_issued = 0;
    end else if (!axi.aw_valid || axi.aw_ready) begin
      axi.aw_valid <= 1'b0;
      if (aw_issued < writes && go()) begin
        burst_t burst;
        logic [DMA_ID_W-1:0] id;
        burst.number = aw_issued;
        burst.len = $urandom_range(AXI_MAX_BEATS - 1);
        id = DMA_ID_W'($urandom);
        axi.aw_valid <= 1'b1;
        axi.aw_id    <= id;
        axi.aw_addr  <= write_addr(aw_issued);
        axi.aw_len   <= AXI_LEN_W'(burst.len);
        w_pending.push_back(burst);
        b_expected[id].push_back(aw_issued);
        aw_issued++;
      end
    end
  end

  // Send write data in address order, sometimes ahead of the address
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.w_valid <= 1'b0;
      axi.w_data  <= '0;
      axi.w_strb  <= '0;
      axi.w_last  <= 1'b0;
      w_active = 1'b0;
      w_beat   = 0;
    end else if (!axi.w_valid || axi.w_ready) begin
      axi.w_valid <= 1'b0;
      if (axi.w_valid && axi.w_last) begin
        w_active = 1'b0;
      end
      if (!w_active && w_pending.size() > 0) begin
        w_burst  = w_pending.pop_front();
        w_active = 1'b1;
        w_beat   = 0;
      end
      if (w_active && w_beat <= w_burst.len && go()) begin
        axi.w_valid <= 1'b1;
        axi.w_data  <= {write_addr(w_burst.number), 8'(w_beat), 80'h0};
        axi.w_strb  <= '1;
        axi.w_last  <= (w_beat == w_burst.len);
        w_beat++;
      end
    end
  end

  // Take write responses, in order within each ID
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.b_ready <= 1'b0;
      b_received = 0;
    end else begin
      if (axi.b_valid && axi.b_ready) begin
        if (b_expected[axi.b_id].size() == 0) begin
          $error("source %0d: write response for idle ID %0d", SOURCE, axi.b_id);
          errors++;
        end else begin
          void'(b_expected[axi.b_id].pop_front());
        end
        if (axi.b_resp != AXI_RESP_OKAY) begin
          $error("source %0d: write response %0d", SOURCE, axi.b_resp);
          errors++;
        end
        b_received++;
      end
      axi.b_ready <= go();
    end
  end

  // Issue read addresses
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.ar_valid <= 1'b0;
      axi.ar_id    <= '0;
      axi.ar_addr  <= '0;
      axi.ar_len   <= '0;
      ar_issued = 0;
    end else if (!axi.ar_valid || axi.ar_ready) begin
      axi.ar_valid <= 1'b0;
      if (ar_issued < reads && go()) begin
        burst_t burst;
        logic [DMA_ID_W-1:0] id;
        burst.number = ar_issued;
        burst.len = $urandom_range(AXI_MAX_BEATS - 1);
        id = DMA_ID_W'($urandom);
        axi.ar_valid <= 1'b1;
        axi.ar_id    <= id;
        axi.ar_addr  <= read_addr(ar_issued);
        axi.ar_len   <= AXI_LEN_W'(burst.len);
        r_expected[id].push_back(burst);
        ar_issued++;
      end
    end
  end

  // Check read data against the memory's pattern, in order within each ID
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.r_ready <= 1'b0;
      r_received = 0;
      for (int id = 0; id < IDS; id++) begin
        r_beat[id] = 0;
      end
    end else begin
      if (axi.r_valid && axi.r_ready) begin
        if (r_expected[axi.r_id].size() == 0) begin
          $error("source %0d: read data for idle ID %0d", SOURCE, axi.r_id);
          errors++;
        end else begin
          burst_t burst;
          burst = r_expected[axi.r_id][0];
          if (axi.r_data !== {read_addr(burst.number), 8'(r_beat[axi.r_id]), 80'h0}) begin
            $error("source %0d: ID %0d read %0d beat %0d has data %h", SOURCE, axi.r_id,
                   burst.number, r_beat[axi.r_id], axi.r_data);
            errors++;
          end
          if (axi.r_last !== (r_beat[axi.r_id] == burst.len)) begin
            $error("source %0d: ID %0d read %0d beat %0d has last %0b", SOURCE, axi.r_id,
                   burst.number, r_beat[axi.r_id], axi.r_last);
            errors++;
          end
          r_beat[axi.r_id]++;
          if (axi.r_last) begin
            void'(r_expected[axi.r_id].pop_front());
            r_beat[axi.r_id] = 0;
            r_received++;
          end
        end
      end
      axi.r_ready <= go();
    end
  end

  assign done = rst_n && (b_received == writes) && (r_received == reads);

  initial begin
    errors = 0;
  end

endmodule
