// Sparse AXI4 memory with random latency

module rxdma_axi_memory
  import ul_pkg::*;
  import rxdma_tb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           ul_axi_if.subordinate axi,
    output int unsigned          protocol_errors
);

  localparam int unsigned IDS = 1 << DMA_ID_W;

  typedef struct {
    logic [DMA_ID_W-1:0] id;
    addr_t               addr;
    int                  beats;
  } burst_t;

  typedef struct {
    logic [DMA_ID_W-1:0] id;
    longint              due;
    logic [1:0]          resp;
    addr_t               addr;
    int                  beats;
    int                  sent;
  } response_t;

  burst_t    aw_queue  [  $];
  int        w_beat;
  addr_t     w_bytes   [  $];
  response_t b_pending [  $];
  response_t r_pending [  $];
  bit        write_open[IDS];
  bit        read_open [IDS];
  int        last_hold;
  int        b_pick;
  int        r_pick;

  function automatic bit go(int stall_percent);
    return int'($urandom_range(99)) >= stall_percent;
  endfunction

  function automatic void fault(string what);
    protocol_errors++;
    $error("axi memory: %s", what);
  endfunction

  function automatic bit crosses_page(addr_t address, int beats);
    return (int'(address[11:0]) + beats * 16) > AXI_BOUNDARY_BYTES;
  endfunction

  initial begin
    protocol_errors = 0;
  end

  // Write address and data
  logic aw_have;
  logic w_ready_random;

  assign axi.w_ready = w_ready_random && aw_have &&
      !((last_beat_stall > 0) && axi.w_valid && axi.w_last && (last_hold < last_beat_stall));

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.aw_ready <= 1'b0;
      w_ready_random <= 1'b0;
      aw_have <= 1'b0;
      w_beat = 0;
      last_hold <= 0;
    end else begin
      if (axi.aw_valid && axi.aw_ready) begin
        burst_t burst;
        burst.id    = axi.aw_id;
        burst.addr  = axi.aw_addr;
        burst.beats = int'(axi.aw_len) + 1;
        if (write_open[axi.aw_id])
          fault($sformatf("write ID %0d reused while outstanding", axi.aw_id));
        if (axi.aw_id >= 16) fault($sformatf("write ID %0d out of range", axi.aw_id));
        if (burst.beats > AXI_MAX_BEATS) fault($sformatf("write burst of %0d beats", burst.beats));
        if (crosses_page(burst.addr, burst.beats))
          fault($sformatf("write at %h crosses 4 KB", burst.addr));
        if (burst.addr[3:0] != 0) fault($sformatf("unaligned write at %h", burst.addr));
        write_open[axi.aw_id] = 1'b1;
        aw_queue.push_back(burst);
      end

      if (axi.w_valid && axi.w_ready) begin
        burst_t    burst;
        addr_t     base;
        response_t response;
        burst = aw_queue[0];
        base  = burst.addr + addr_t'(16 * w_beat);
        for (int i = 0; i < 16; i++) begin
          if (axi.w_strb[i]) begin
            write_byte(base + addr_t'(i), axi.w_data[8*i+:8]);
            written_cycle[base+addr_t'(i)] = cycle;
            w_bytes.push_back(base + addr_t'(i));
          end
        end
        w_beat++;
        if (axi.w_last != (w_beat == burst.beats)) begin
          fault($sformatf("WLAST %0d on beat %0d of %0d", axi.w_last, w_beat, burst.beats));
        end
        if (w_beat == burst.beats) begin
          void'(aw_queue.pop_front());
          response.id    = burst.id;
          response.due   = cycle + longint'(random_range(latency_min, latency_max));
          response.resp  = AXI_RESP_OKAY;
          response.addr  = burst.addr;
          response.beats = burst.beats;
          response.sent  = 0;
          if (error_percent > 0 && burst.addr >= error_low && burst.addr < error_high &&
              int'($urandom_range(
                  99
              )) < error_percent) begin
            response.resp = AXI_RESP_SLVERR;
          end
          foreach (w_bytes[i]) begin
            errored[w_bytes[i]] = (response.resp != AXI_RESP_OKAY);
          end
          b_pending.push_back(response);
          w_bytes.delete();
          w_beat = 0;
        end
        last_hold <= 0;
      end else if (axi.w_valid && axi.w_last) begin
        // Hold every last beat for a while when asked
        last_hold <= last_hold + 1;
      end

      axi.aw_ready   <= go(aw_stall_percent);
      w_ready_random <= go(w_stall_percent);
      aw_have        <= (aw_queue.size() > 0);
    end
  end

  // Write responses, any due one in random order
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.b_valid <= 1'b0;
      b_pick = -1;
    end else begin
      if (axi.b_valid && axi.b_ready) begin
        response_t response;
        response = b_pending[b_pick];
        b_pending.delete(b_pick);
        write_open[response.id] = 1'b0;
        for (int i = 0; i < 16 * response.beats; i++) begin
          addr_t address;
          address = response.addr + addr_t'(i);
          if (written_cycle.exists(address) && !acked_cycle.exists(address)) begin
            acked_cycle[address] = cycle;
          end
        end
        b_pick = -1;
      end
      if (b_pick < 0) begin
        int due[$];
        due.delete();
        foreach (b_pending[i]) begin
          if (b_pending[i].due <= cycle) due.push_back(i);
        end
        if (due.size() > 0 && go(10)) begin
          b_pick = due[$urandom_range(due.size()-1)];
          axi.b_valid <= 1'b1;
          axi.b_id    <= b_pending[b_pick].id;
          axi.b_resp  <= b_pending[b_pick].resp;
        end else begin
          axi.b_valid <= 1'b0;
        end
      end
    end
  end

  // Read address
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.ar_ready <= 1'b0;
    end else begin
      if (axi.ar_valid && axi.ar_ready) begin
        response_t request;
        request.id    = axi.ar_id;
        request.addr  = axi.ar_addr;
        request.beats = int'(axi.ar_len) + 1;
        request.due   = cycle + longint'(random_range(latency_min, latency_max));
        request.resp  = AXI_RESP_OKAY;
        request.sent  = 0;
        if (read_open[axi.ar_id])
          fault($sformatf("read ID %0d reused while outstanding", axi.ar_id));
        if (axi.ar_id < 16) fault($sformatf("read ID %0d out of range", axi.ar_id));
        if (request.beats > AXI_MAX_BEATS)
          fault($sformatf("read burst of %0d beats", request.beats));
        if (crosses_page(request.addr, request.beats))
          fault($sformatf("read at %h crosses 4 KB", request.addr));
        read_open[axi.ar_id] = 1'b1;
        r_pending.push_back(request);
      end
      axi.ar_ready <= go(ar_stall_percent);
    end
  end

  // Read data, beats of due reads interleaved at random
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.r_valid <= 1'b0;
      r_pick = -1;
    end else begin
      if (axi.r_valid && axi.r_ready) begin
        r_pending[r_pick].sent++;
        if (r_pending[r_pick].sent == r_pending[r_pick].beats) begin
          read_open[r_pending[r_pick].id] = 1'b0;
          r_pending.delete(r_pick);
        end
        r_pick = -1;
      end
      if (r_pick < 0) begin
        int due[$];
        due.delete();
        foreach (r_pending[i]) begin
          if (r_pending[i].due <= cycle) due.push_back(i);
        end
        if (due.size() > 0 && go(r_gap_percent)) begin
          addr_t base;
          r_pick = due[$urandom_range(due.size()-1)];
          base   = r_pending[r_pick].addr + addr_t'(16 * r_pending[r_pick].sent);
          axi.r_valid <= 1'b1;
          axi.r_id    <= r_pending[r_pick].id;
          axi.r_resp  <= AXI_RESP_OKAY;
          axi.r_last  <= (r_pending[r_pick].sent + 1 == r_pending[r_pick].beats);
          for (int i = 0; i < 16; i++) begin
            axi.r_data[8*i+:8] <= read_byte(base + addr_t'(i));
          end
        end else begin
          axi.r_valid <= 1'b0;
        end
      end
    end
  end

endmodule
