// XGMII transmit monitor

module tb_pcs_tx_mon
  import ul_pkg::*;
  import ul_model_pkg::*;
  import tb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic   [63:0] txd,
    input logic   [ 7:0] txc,
    input logic          tx_valid
);

  localparam byte unsigned CH_IDLE = 8'h07;
  localparam byte unsigned CH_START = 8'hFB;
  localparam byte unsigned CH_TERM = 8'hFD;
  localparam byte unsigned CH_ERROR = 8'hFE;
  localparam byte unsigned PREAMBLE = 8'h55;
  localparam byte unsigned SFD = 8'hD5;

  typedef enum int {
    MON_IDLE,
    MON_PREAMBLE,
    MON_DATA
  } mon_state_e;

  // Decoded frames for the tests, and every frame since the last clear
  tb_wire_frame frames[$];
  int frame_count;
  int error_count;
  bit enable_checks = 1;

  // 10 Gb/s pattern, phase0 is a cycle in phase 0
  longint phase0 = -1;
  longint last_valid_cycle = -1;
  int valid_pattern_errors;

  // Last word time, for reports of the wire use
  longint busy_words;
  longint words_seen;

  mon_state_e state;
  tb_wire_frame current;
  int preamble_count;
  int pcap_fd;

  // Open the pcap file, nanosecond timestamps, FCS stripped
  task automatic pcap_open(string path);
    pcap_fd = $fopen(path, "wb");
    if (pcap_fd == 0) begin
      $error("tx monitor: cannot open %s", path);
      return;
    end
    put32(32'hA1B2_3C4D);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(65535);
    put32(1);
  endtask

  task automatic pcap_close();
    if (pcap_fd != 0) $fclose(pcap_fd);
    pcap_fd = 0;
  endtask

  function automatic void put16(logic [15:0] value);
    $fwrite(pcap_fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  function automatic void put32(logic [31:0] value);
    $fwrite(pcap_fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function automatic void pcap_write(tb_wire_frame f);
    ptp_time_t t;
    int length;
    if (pcap_fd == 0) return;
    t = ptp_of_mtime(f.sfd_time);
    length = (f.data.size() >= 4) ? f.data.size() - 4 : f.data.size();
    put32(t.sec[31:0]);
    put32(32'(t.ns));
    put32(length);
    put32(length);
    for (int i = 0; i < length; i++) $fwrite(pcap_fd, "%c", f.data[i]);
  endfunction

  // Finish a frame: FCS, pcap, queue
  function automatic void close_frame();
    int n;
    n = current.data.size();
    current.fcs_ok = 0;
    if (n >= 4) begin
      logic [31:0] fcs;
      fcs = crc32(current.data, n - 4);
      current.fcs_ok = (fcs == {current.data[n-1], current.data[n-2], current.data[n-3],
                                current.data[n-4]});
    end
    current.id = frame_count;
    frame_count++;
    if (enable_checks && !current.fcs_ok) begin
      $error("tx monitor: frame %0d (%0d bytes, SFD cycle %0d) has a bad FCS", current.id, n,
             current.sfd_cycle);
      error_count++;
    end
    if (enable_checks && current.error_char) begin
      $error("tx monitor: frame %0d carries /E/ or a control character", current.id);
      error_count++;
    end
    frames.push_back(current);
    pcap_write(current);
  endfunction

  // Pattern check at 10 Gb/s, 1 0 1 0 0
  always @(posedge clk) begin
    if (!rst_n) begin
      phase0 <= -1;
      last_valid_cycle <= -1;
    end else if (!rate10) begin
      if (enable_checks && tx_valid !== 1'b1) begin
        $error("tx monitor: xgmii_tx_valid is %b at 25 Gb/s in cycle %0d", tx_valid, cycle);
        valid_pattern_errors++;
      end
    end else if (tx_valid === 1'b1) begin
      // Only a gap of three (phase 2 to phase 0) tells the phase, also across a rate switch
      if (phase0 < 0) begin
        if (last_valid_cycle >= 0 && cycle - last_valid_cycle == 3) phase0 <= cycle;
      end else if (enable_checks && !word_valid(cycle, 1'b1, phase0)) begin
        $error("tx monitor: xgmii_tx_valid out of pattern in cycle %0d", cycle);
        valid_pattern_errors++;
      end
      last_valid_cycle <= cycle;
    end else if (phase0 >= 0 && enable_checks && word_valid(cycle, 1'b1, phase0)) begin
      $error("tx monitor: xgmii_tx_valid low in a valid phase, cycle %0d", cycle);
      valid_pattern_errors++;
    end
  end

  // Decode words
  always @(posedge clk) begin
    if (!rst_n) begin
      state = MON_IDLE;
    end else if (tx_valid === 1'b1) begin
      words_seen++;
      if (state != MON_IDLE || txd[7:0] != CH_IDLE || txc[0] != 1'b1) busy_words++;
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] ch;
        logic ctl;
        ch  = txd[8*lane+:8];
        ctl = txc[lane];
        case (state)
          MON_IDLE: begin
            if (ctl && ch == CH_START) begin
              current = new();
              current.start_cycle = cycle;
              current.start_lane = lane;
              if (lane != 0 && lane != 4) begin
                current.bad_start = 1;
                if (enable_checks) $error("tx monitor: /S/ in lane %0d, cycle %0d", lane, cycle);
                error_count++;
              end
              preamble_count = 1;
              state = MON_PREAMBLE;
            end else if (ctl !== 1'b1 || ch !== CH_IDLE) begin
              if (enable_checks) begin
                $error("tx monitor: %s %02h in lane %0d between frames, cycle %0d",
                       ctl ? "control" : "data", ch, lane, cycle);
              end
              error_count++;
            end
          end
          MON_PREAMBLE: begin
            if (!ctl && preamble_count < 7 && ch == PREAMBLE) begin
              preamble_count++;
            end else if (!ctl && preamble_count == 7 && ch == SFD) begin
              current.sfd_cycle = cycle;
              current.sfd_lane = lane;
              current.sfd_time = clock_model.sfd_time(cycle, lane, rate10);
              state = MON_DATA;
            end else begin
              if (enable_checks) begin
                $error("tx monitor: bad preamble byte %02h (control %b) in cycle %0d lane %0d", ch,
                       ctl, cycle, lane);
              end
              error_count++;
              state = ctl ? MON_IDLE : MON_PREAMBLE;
            end
          end
          MON_DATA: begin
            if (!ctl) current.data.push_back(ch);
            else if (ch == CH_TERM) begin
              current.end_cycle = cycle;
              current.end_lane  = lane;
              close_frame();
              state = MON_IDLE;
              // The rest of the word must be idle
              for (int rest = lane + 1; rest < 8; rest++) begin
                if (enable_checks && (!txc[rest] || txd[8*rest+:8] != CH_IDLE)) begin
                  $error("tx monitor: lane %0d after /T/ is not idle, cycle %0d", rest, cycle);
                  error_count++;
                end
              end
              break;
            end else begin
              current.error_char = 1;
              current.data.push_back(ch);
            end
          end
          default: state = MON_IDLE;
        endcase
      end
    end
  end

  // Drop collected frames
  function automatic void clear();
    frames.delete();
  endfunction

endmodule
