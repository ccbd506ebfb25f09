// XGMII receive driver

module tb_pcs_rx_drv
  import ul_pkg::*;
  import ul_model_pkg::*;
  import tb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    output logic   [63:0] rxd,
    output logic   [ 7:0] rxc,
    output logic          rx_valid
);

  localparam byte unsigned CH_IDLE = 8'h07;
  localparam byte unsigned CH_START = 8'hFB;
  localparam byte unsigned CH_TERM = 8'hFD;
  localparam byte unsigned CH_ERROR = 8'hFE;

  // Stream entry: byte, control flag, and the frame whose SFD it is
  typedef struct {
    byte unsigned ch;
    bit ctl;
    int sfd_of;
  } lane_t;

  tb_wire_frame pending[$];
  tb_wire_frame sent[$];
  lane_t stream[$];
  int next_id;
  int deficit;
  // Start-lane policy when a frame does not force one: 0 lane 0 only, 4 lane 4 only, -1 either
  int start_policy = -1;
  // Extra idle bytes after every frame, on top of the minimum gap
  int extra_gap;
  longint frames_sent;
  longint bytes_sent;
  int phase;
  bit idle_only;

  // Queue a frame, FCS excluded, and return its id
  function automatic int send(tb_wire_frame f);
    f.id = next_id;
    next_id++;
    pending.push_back(f);
    return f.id;
  endfunction

  function automatic bit busy();
    return pending.size() != 0 || stream.size() > 8;
  endfunction

  function automatic void push(byte unsigned ch, bit ctl, int sfd_of = -1);
    lane_t l;
    l.ch = ch;
    l.ctl = ctl;
    l.sfd_of = sfd_of;
    stream.push_back(l);
  endfunction

  // Append idles so the next /S/ falls on an allowed lane
  function automatic void align(tb_wire_frame f);
    int lanes_allowed;
    int position;
    lanes_allowed = (f.force_start_lane >= 0) ? f.force_start_lane : start_policy;
    while (stream.size() % 4 != 0) push(CH_IDLE, 1);
    position = stream.size() % 8;
    if (lanes_allowed == 0 && position != 0) repeat (4) push(CH_IDLE, 1);
    if (lanes_allowed == 4 && position != 4) repeat (4) push(CH_IDLE, 1);
  endfunction

  // Minimum gap after /T/, rounded to a 4-byte boundary with deficit idle count
  function automatic void gap();
    int misalign;
    // The /T/ already counts as the first of twelve gap bytes
    repeat (11 + extra_gap) push(CH_IDLE, 1);
    misalign = stream.size() % 4;
    if (misalign != 0) begin
      if (deficit + misalign <= 3) begin
        repeat (misalign) void'(stream.pop_back());
        deficit += misalign;
      end else begin
        repeat (4 - misalign) push(CH_IDLE, 1);
        deficit -= 4 - misalign;
        if (deficit < 0) deficit = 0;
      end
    end
  endfunction

  // Serialize one frame into the stream
  function automatic void encode(tb_wire_frame f);
    byte unsigned bytes[$];
    logic [31:0] fcs;
    align(f);
    bytes = f.data;
    fcs   = crc32(bytes, bytes.size());
    if (f.inject_bad_fcs) fcs ^= 32'h0000_0100;
    bytes.push_back(fcs[7:0]);
    bytes.push_back(fcs[15:8]);
    bytes.push_back(fcs[23:16]);
    bytes.push_back(fcs[31:24]);
    f.start_lane = stream.size() % 8;
    push(CH_START, 1);
    repeat (6) push(8'h55, 0);
    push(8'hD5, 0, f.id);
    foreach (bytes[i]) begin
      if (i == f.inject_error_at) push(CH_ERROR, 1);
      else push(bytes[i], 0);
    end
    push(CH_TERM, 1);
    gap();
    bytes_sent += bytes.size();
    sent.push_back(f);
  endfunction

  function automatic tb_wire_frame find_sent(int id);
    for (int i = sent.size() - 1; i >= 0; i--) if (sent[i].id == id) return sent[i];
    return null;
  endfunction

  // Drive one word per valid cycle, two in five at 10 Gb/s
  always @(posedge clk) begin
    longint word_cycle;
    bit valid;
    word_cycle = cycle + 1;
    if (!rst_n) begin
      rxd <= {8{CH_IDLE}};
      rxc <= 8'hFF;
      rx_valid <= 1'b1;
      stream.delete();
      pending.delete();
      deficit = 0;
      phase   = 0;
    end else begin
      valid = !rate10 || phase == 0 || phase == 2;
      phase = (phase == 4) ? 0 : phase + 1;
      rx_valid <= valid;
      if (valid) begin
        logic [63:0] data;
        logic [ 7:0] control;
        while (stream.size() < 16 && pending.size() != 0 && !idle_only) encode(pending.pop_front());
        for (int lane = 0; lane < 8; lane++) begin
          lane_t l;
          if (stream.size() != 0) l = stream.pop_front();
          else begin
            l.ch = CH_IDLE;
            l.ctl = 1;
            l.sfd_of = -1;
          end
          data[8*lane+:8] = l.ch;
          control[lane]   = l.ctl;
          if (l.sfd_of >= 0) begin
            tb_wire_frame f;
            f = find_sent(l.sfd_of);
            if (f != null) begin
              f.sfd_cycle = word_cycle;
              f.sfd_lane = lane;
              f.sfd_time = clock_model.sfd_time(word_cycle, lane, rate10);
              f.driven_cycle = word_cycle;
              frames_sent++;
            end
          end
        end
        rxd <= data;
        rxc <= control;
      end else begin
        rxd <= {8{CH_IDLE}};
        rxc <= 8'hFF;
      end
    end
  end

endmodule
