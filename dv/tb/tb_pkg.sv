// Top-level testbench shared state

package tb_pkg;
  import ul_pkg::*;
  import ul_model_pkg::*;

  // Launch-time frames placed at an opening of their window, for the cover points
  typedef enum int {
    OPENING_NONE,
    OPENING_FIRST,
    OPENING_BEFORE
  } opening_case_e;

  // Frame seen on, or sent to, the XGMII pins
  class tb_wire_frame;
    int id;
    byte unsigned data[$];
    bit fcs_ok;
    bit error_char;
    bit bad_start;
    longint start_cycle;
    int start_lane;
    longint sfd_cycle;
    int sfd_lane;
    longint end_cycle;
    int end_lane;
    mtime_t sfd_time;

    // Error injection on the RX driver
    bit inject_bad_fcs;
    int inject_error_at;
    int force_start_lane;
    longint driven_cycle;

    function new();
      id = -1;
      inject_error_at = -1;
      force_start_lane = -1;
    endfunction
  endclass

  // Frame posted on a transmit ring
  class tb_tx_post;
    int cookie;
    int cls;
    int sc;
    bit macsec;
    bit launch;
    mtime_t launch_time;
    byte unsigned frame[$];
    int buffers;
    longint post_cycle;
    int desc_index;
    // From the completion
    bit done;
    bit checked;
    int status;
    int an;
    logic [63:0] pn;
    mtime_t cpl_time;
    // Position of its record among all completions read
    int cpl_serial;
  endclass

  // Frame returned by rx_expect
  class tb_rx_result;
    byte unsigned frame[$];
    rx_cpl_t record;
    mtime_t timestamp;
    int ring;
  endclass

  // Clock and SecY models shared by every BFM and test
  ul_clock_model clock_model = new();
  ul_secy_model secy_model = new();
  ul_gcl_model gcl_model = new();
  bit rate10 = 0;

  // Receive clears that the RTL testbench saw, and those that dropped a frame buffer read
  int rx_clears_seen = 0;
  int rx_clears_on_read = 0;

  // Ethernet CRC-32, reflected, over a byte queue
  function automatic logic [31:0] crc32(const ref byte unsigned data[$], input int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= 32'(data[i]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // Bytes as hex, for files and messages
  function automatic string hex_bytes(const ref byte unsigned data[$]);
    string s;
    s = "";
    foreach (data[i]) s = {s, $sformatf("%02x", data[i])};
    return s;
  endfunction

  // Parse a hex string into bytes
  function automatic void parse_hex(string s, ref byte unsigned data[$]);
    data.delete();
    for (int i = 0; i + 1 < s.len(); i += 2) begin
      string pair;
      pair = s.substr(i, i + 1);
      data.push_back(8'(pair.atohex()));
    end
  endfunction

  // Random frame: DA, SA, optional VLAN tag, EtherType, payload
  function automatic void random_frame(int length, int vlan_pcp, bit ptp,
                                       ref byte unsigned data[$]);
    data.delete();
    data.push_back(8'h02);
    repeat (5) data.push_back(8'($urandom));
    data.push_back(8'h02);
    data.push_back(8'h00);
    repeat (4) data.push_back(8'($urandom));
    if (vlan_pcp >= 0) begin
      data.push_back(8'h81);
      data.push_back(8'h00);
      data.push_back(8'(vlan_pcp << 5));
      data.push_back(8'h64);
    end
    if (ptp) begin
      data.push_back(8'h88);
      data.push_back(8'hF7);
      // Sync message header, version 2
      data.push_back(8'h00);
      data.push_back(8'h02);
      data.push_back(8'h00);
      data.push_back(8'd44);
      // Rest of the 44-byte Sync message, so the frame decodes whole
      repeat (40) data.push_back(8'h00);
    end else begin
      data.push_back(8'h08);
      data.push_back(8'h00);
      data.push_back(8'h45);
      data.push_back(8'h00);
    end
    while (data.size() < length) data.push_back(8'($urandom));
    if (!ptp) fix_ipv4_header(data, (vlan_pcp >= 0) ? 18 : 14);
  endfunction

  // Give the random IPv4 header a true total length, no fragmentation, protocol 253 and a valid
  // checksum, so that the decoder reads no trailer into the random payload. The random bytes
  // are drawn as before and only overwritten here, so the random sequence of a test is kept.
  function automatic void fix_ipv4_header(ref byte unsigned data[$], input int start);
    int unsigned total;
    int unsigned sum;
    if (data.size() < start + 20) return;
    total = data.size() - start;
    data[start+2] = 8'(total >> 8);
    data[start+3] = 8'(total);
    data[start+6] = 8'h00;
    data[start+7] = 8'h00;
    data[start+8] = 8'd64;
    data[start+9] = 8'd253;
    data[start+10] = 8'h00;
    data[start+11] = 8'h00;
    sum = 0;
    for (int i = 0; i < 20; i += 2) sum += {data[start+i], data[start+i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    sum = ~sum & 16'hFFFF;
    data[start+10] = 8'(sum >> 8);
    data[start+11] = 8'(sum);
  endfunction

endpackage
