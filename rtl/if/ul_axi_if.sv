// AXI4 channels between a DMA and the arbiter

interface ul_axi_if #(
    parameter int unsigned ID_W = ul_pkg::AXI_ID_W
);
  import ul_pkg::*;

  logic [      ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [ AXI_LEN_W-1:0] aw_len;
  logic                  aw_valid;
  logic                  aw_ready;

  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;
  logic                  w_valid;
  logic                  w_ready;

  logic [      ID_W-1:0] b_id;
  logic [           1:0] b_resp;
  logic                  b_valid;
  logic                  b_ready;

  logic [      ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [ AXI_LEN_W-1:0] ar_len;
  logic                  ar_valid;
  logic                  ar_ready;

  logic [      ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;
  logic                  r_valid;
  logic                  r_ready;

  modport manager(
      output aw_id,
      output aw_addr,
      output aw_len,
      output aw_valid,
      input aw_ready,
      output w_data,
      output w_strb,
      output w_last,
      output w_valid,
      input w_ready,
      input b_id,
      input b_resp,
      input b_valid,
      output b_ready,
      output ar_id,
      output ar_addr,
      output ar_len,
      output ar_valid,
      input ar_ready,
      input r_id,
      input r_data,
      input r_resp,
      input r_last,
      input r_valid,
      output r_ready
  );

  modport subordinate(
      input aw_id,
      input aw_addr,
      input aw_len,
      input aw_valid,
      output aw_ready,
      input w_data,
      input w_strb,
      input w_last,
      input w_valid,
      output w_ready,
      output b_id,
      output b_resp,
      output b_valid,
      input b_ready,
      input ar_id,
      input ar_addr,
      input ar_len,
      input ar_valid,
      output ar_ready,
      output r_id,
      output r_data,
      output r_resp,
      output r_last,
      output r_valid,
      input r_ready
  );

  modport monitor(
      input aw_id,
      input aw_addr,
      input aw_len,
      input aw_valid,
      input aw_ready,
      input w_data,
      input w_strb,
      input w_last,
      input w_valid,
      input w_ready,
      input b_id,
      input b_resp,
      input b_valid,
      input b_ready,
      input ar_id,
      input ar_addr,
      input ar_len,
      input ar_valid,
      input ar_ready,
      input r_id,
      input r_data,
      input r_resp,
      input r_last,
      input r_valid,
      input r_ready
  );
endinterface
