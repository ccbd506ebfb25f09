// Random AXI4 subordinate on the flat manager port

module axi_memory_model
  import ul_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  int                           stall_percent,
    input  logic        [  AXI_ID_W-1:0] m_axi_awid,
    input  logic        [AXI_ADDR_W-1:0] m_axi_awaddr,
    input  logic        [ AXI_LEN_W-1:0] m_axi_awlen,
    input  logic        [           2:0] m_axi_awsize,
    input  logic        [           1:0] m_axi_awburst,
    input  logic                         m_axi_awvalid,
    output logic                         m_axi_awready,
    input  logic        [AXI_DATA_W-1:0] m_axi_wdata,
    input  logic        [AXI_STRB_W-1:0] m_axi_wstrb,
    input  logic                         m_axi_wlast,
    input  logic                         m_axi_wvalid,
    output logic                         m_axi_wready,
    output logic        [  AXI_ID_W-1:0] m_axi_bid,
    output logic        [           1:0] m_axi_bresp,
    output logic                         m_axi_bvalid,
    input  logic                         m_axi_bready,
    input  logic        [  AXI_ID_W-1:0] m_axi_arid,
    input  logic        [AXI_ADDR_W-1:0] m_axi_araddr,
    input  logic        [ AXI_LEN_W-1:0] m_axi_arlen,
    input  logic        [           2:0] m_axi_arsize,
    input  logic        [           1:0] m_axi_arburst,
    input  logic                         m_axi_arvalid,
    output logic                         m_axi_arready,
    output logic        [  AXI_ID_W-1:0] m_axi_rid,
    output logic        [AXI_DATA_W-1:0] m_axi_rdata,
    output logic        [           1:0] m_axi_rresp,
    output logic                         m_axi_rlast,
    output logic                         m_axi_rvalid,
    input  logic                         m_axi_rready,
    output int unsigned                  errors,
    output int unsigned                  interleaved
);

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           beat;
  } request_t;

  typedef logic [AXI_DATA_W-1:0] beats_t[$];

  request_t                aw_queue   [$];
  beats_t                  w_queue    [$];
  beats_t                  w_current;
  request_t                b_pending  [$];
  request_t                r_pending  [$];
  logic     [AXI_ID_W-1:0] open_id;
  bit                      burst_open;

  function automatic bit go();
    return $urandom_range(99) >= stall_percent;
  endfunction

  // Pick a random entry that is the oldest of its ID, so each ID stays in order
  function automatic int pick(ref request_t pending[$]);
    int index;
    index = $urandom_range(pending.size() - 1);
    for (int i = 0; i < index; i++) begin
      if (pending[i].id == pending[index].id) begin
        return i;
      end
    end
    return index;
  endfunction

  // Take addresses and data, pair each address with its data burst
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      w_current.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        request_t request;
        request.id   = m_axi_awid;
        request.addr = m_axi_awaddr;
        request.len  = m_axi_awlen;
        request.beat = 0;
        if (m_axi_awsize != 3'b100 || m_axi_awburst != AXI_BURST_INCR) begin
          $error("memory: AW size %0d burst %0d", m_axi_awsize, m_axi_awburst);
          errors++;
        end
        aw_queue.push_back(request);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != '1) begin
          $error("memory: partial strobe %h", m_axi_wstrb);
          errors++;
        end
        w_current.push_back(m_axi_wdata);
        if (m_axi_wlast) begin
          w_queue.push_back(w_current);
          w_current.delete();
        end
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        request_t request;
        beats_t   beats;
        request = aw_queue.pop_front();
        beats   = w_queue.pop_front();
        if (beats.size() != request.len + 1) begin
          $error("memory: ID %h got %0d beats for AWLEN %0d", request.id, beats.size(),
                 request.len);
          errors++;
        end
        if (request.id[AXI_ID_W-1] !== request.addr[36]) begin
          $error("memory: ID %h on an address of source %0d", request.id, request.addr[36]);
          errors++;
        end
        foreach (beats[beat]) begin
          if (beats[beat] !== {request.addr, 8'(beat), 80'h0}) begin
            $error("memory: write to %h beat %0d has data %h", request.addr, beat, beats[beat]);
            errors++;
          end
        end
        b_pending.push_back(request);
      end
      m_axi_awready <= go();
      m_axi_wready  <= go();
    end
  end

  // Return write responses out of order across IDs
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
      m_axi_bid    <= '0;
      m_axi_bresp  <= AXI_RESP_OKAY;
      b_pending.delete();
    end else if (!m_axi_bvalid || m_axi_bready) begin
      m_axi_bvalid <= 1'b0;
      if (b_pending.size() > 0 && go()) begin
        int index;
        index = pick(b_pending);
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= b_pending[index].id;
        b_pending.delete(index);
      end
    end
  end

  // Take read addresses
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        request_t request;
        request.id   = m_axi_arid;
        request.addr = m_axi_araddr;
        request.len  = m_axi_arlen;
        request.beat = 0;
        if (m_axi_arsize != 3'b100 || m_axi_arburst != AXI_BURST_INCR) begin
          $error("memory: AR size %0d burst %0d", m_axi_arsize, m_axi_arburst);
          errors++;
        end
        if (request.id[AXI_ID_W-1] !== request.addr[36]) begin
          $error("memory: read ID %h on an address of source %0d", request.id, request.addr[36]);
          errors++;
        end
        r_pending.push_back(request);
      end
      m_axi_arready <= go();
    end
  end

  // Return read beats, switching between IDs at random
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      m_axi_rid    <= '0;
      m_axi_rdata  <= '0;
      m_axi_rresp  <= AXI_RESP_OKAY;
      m_axi_rlast  <= 1'b0;
      r_pending.delete();
      burst_open = 1'b0;
      open_id = '0;
      interleaved = 0;
    end else if (!m_axi_rvalid || m_axi_rready) begin
      m_axi_rvalid <= 1'b0;
      if (r_pending.size() > 0 && go()) begin
        int index;
        index = pick(r_pending);
        if (burst_open && r_pending[index].id != open_id) begin
          interleaved++;
        end
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= r_pending[index].id;
        m_axi_rdata  <= {r_pending[index].addr, 8'(r_pending[index].beat), 80'h0};
        m_axi_rlast  <= (r_pending[index].beat == r_pending[index].len);
        if (r_pending[index].beat == r_pending[index].len) begin
          burst_open = 1'b0;
          r_pending.delete(index);
        end else begin
          burst_open = 1'b1;
          open_id = r_pending[index].id;
          r_pending[index].beat++;
        end
      end
    end
  end

  initial begin
    errors = 0;
  end

endmodule
