interface lgn_axi_if #(
    parameter int unsigned ADDR_W = 64,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W   = 8,
    parameter int unsigned USER_W = 36
) ();

  localparam int unsigned STRB_W = DATA_W / 8;

  // write address
  logic [  ID_W-1:0] aw_id;
  logic [ADDR_W-1:0] aw_addr;
  logic [       7:0] aw_len;
  logic [       2:0] aw_size;
  logic [       1:0] aw_burst;
  logic              aw_lock;
  logic [       3:0] aw_cache;
  logic [       2:0] aw_prot;
  logic [       3:0] aw_qos;
  logic [       3:0] aw_region;
  logic [USER_W-1:0] aw_user;
  logic [       5:0] aw_atop;
  logic              aw_valid;
  logic              aw_ready;

  // write data
  logic [DATA_W-1:0] w_data;
  logic [STRB_W-1:0] w_strb;
  logic              w_last;
  logic              w_valid;
  logic              w_ready;

  // write response, b_user and r_user carry the page-request hint upstream
  logic [  ID_W-1:0] b_id;
  logic [       1:0] b_resp;
  logic              b_user;
  logic              b_valid;
  logic              b_ready;

  // read address
  logic [  ID_W-1:0] ar_id;
  logic [ADDR_W-1:0] ar_addr;
  logic [       7:0] ar_len;
  logic [       2:0] ar_size;
  logic [       1:0] ar_burst;
  logic              ar_lock;
  logic [       3:0] ar_cache;
  logic [       2:0] ar_prot;
  logic [       3:0] ar_qos;
  logic [       3:0] ar_region;
  logic [USER_W-1:0] ar_user;
  logic              ar_valid;
  logic              ar_ready;

  // read data
  logic [  ID_W-1:0] r_id;
  logic [DATA_W-1:0] r_data;
  logic [       1:0] r_resp;
  logic              r_user;
  logic              r_last;
  logic              r_valid;
  logic              r_ready;

  modport master(
      output aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      output aw_region, aw_user, aw_atop, aw_valid,
      input aw_ready,
      output w_data, w_strb, w_last, w_valid,
      input w_ready,
      input b_id, b_resp, b_user, b_valid,
      output b_ready,
      output ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      output ar_region, ar_user, ar_valid,
      input ar_ready,
      input r_id, r_data, r_resp, r_user, r_last, r_valid,
      output r_ready
  );

  modport slave(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_region, aw_user, aw_atop, aw_valid,
      output aw_ready,
      input w_data, w_strb, w_last, w_valid,
      output w_ready,
      output b_id, b_resp, b_user, b_valid,
      input b_ready,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_region, ar_user, ar_valid,
      output ar_ready,
      output r_id, r_data, r_resp, r_user, r_last, r_valid,
      input r_ready
  );

  modport monitor(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_region, aw_user, aw_atop, aw_valid, aw_ready,
      input w_data, w_strb, w_last, w_valid, w_ready,
      input b_id, b_resp, b_user, b_valid, b_ready,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_region, ar_user, ar_valid, ar_ready,
      input r_id, r_data, r_resp, r_user, r_last, r_valid, r_ready
  );

endinterface
