// Key, H and salt store port, and H derivation

interface ul_keyrd_if;
  import ul_pkg::*;

  // Read, data valid KEYRD_LATENCY cycles later
  logic                    rd_en;
  logic   [KEY_SLOT_W-1:0] rd_slot;
  logic   [         255:0] rd_key;
  logic   [         127:0] rd_h;
  logic   [         127:0] rd_h2;
  logic   [          31:0] rd_ssci;
  logic   [          95:0] rd_salt;

  // Store writes only in cycles the engine grants
  logic                    wr_req;
  logic                    wr_grant;

  // H derivation for a newly written key
  logic                    hreq_valid;
  logic   [KEY_SLOT_W-1:0] hreq_slot;
  suite_e                  hreq_suite;
  logic                    hreq_ready;
  logic                    hresp_valid;
  logic   [KEY_SLOT_W-1:0] hresp_slot;
  logic   [         127:0] hresp_h;
  logic   [         127:0] hresp_h2;

  modport store(
      input rd_en,
      input rd_slot,
      output rd_key,
      output rd_h,
      output rd_h2,
      output rd_ssci,
      output rd_salt,
      output wr_req,
      input wr_grant,
      output hreq_valid,
      output hreq_slot,
      output hreq_suite,
      input hreq_ready,
      input hresp_valid,
      input hresp_slot,
      input hresp_h,
      input hresp_h2
  );

  modport engine(
      output rd_en,
      output rd_slot,
      input rd_key,
      input rd_h,
      input rd_h2,
      input rd_ssci,
      input rd_salt,
      input wr_req,
      output wr_grant,
      input hreq_valid,
      input hreq_slot,
      input hreq_suite,
      output hreq_ready,
      output hresp_valid,
      output hresp_slot,
      output hresp_h,
      output hresp_h2
  );
endinterface
