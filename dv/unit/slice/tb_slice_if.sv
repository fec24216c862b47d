interface tb_slice_if
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk
);

  logic rst_n;
  window_base_t hbm_base;
  logic init_done;

  // device requests and snoop responses
  logic [Devices-1:0] req_valid;
  home_req_t [Devices-1:0] req;
  logic [Devices-1:0] req_pop;
  logic [Devices-1:0] srsp_valid;
  srsp_msg_t [Devices-1:0] srsp;
  logic [Devices-1:0] srsp_ready;

  // responses and snoops toward the links
  logic rsp_valid;
  home_rsp_t rsp;
  data_t rsp_data;
  logic rsp_grant;
  logic snp_valid;
  home_snp_t snp;
  logic [Devices-1:0] snp_grant;

  // a device whose link is down, whose buffered requests the link drops
  logic [Devices-1:0] link_down;

  // link side of the grants, set by the testbench each cycle
  logic [Devices-1:0] rsp_allow;
  logic [Devices-1:0] fdat_allow;
  logic [Devices-1:0] snp_allow;

  // host port
  logic host_valid;
  host_op_t host;
  logic host_pop;
  logic host_rsp_valid;
  host_rsp_t host_rsp;
  logic host_rsp_ready;

  // region unit
  line_t owner_line;
  owner_t owner;
  owner_t owner_table[Regions];
  logic walk_valid;
  walk_step_t walk;
  logic walk_ready;
  logic walk_done;
  logic walk_more;
  logic claim_valid;
  region_addr_t claim_region;
  logic claim_live;
  logic [Devices-1:0] dev_masked;

  // memory port
  logic mem_aw_valid;
  logic mem_aw_ready;
  mem_ax_t mem_aw;
  logic mem_w_valid;
  logic mem_w_ready;
  axi_w_t mem_w;
  logic mem_b_valid;
  logic mem_b_ready;
  mem_b_t mem_b;
  logic mem_ar_valid;
  logic mem_ar_ready;
  mem_ax_t mem_ar;
  logic mem_r_valid;
  logic mem_r_ready;
  mem_r_t mem_r;

  slice_evt_t evt;
  home_err_t err;

  // the links grant in the offer's own cycle, with the credits the message needs
  assign rsp_grant = rsp_valid && rsp_allow[rsp.dev] && (!rsp.with_data || fdat_allow[rsp.dev]);
  assign snp_grant = snp_valid ? (snp.mask & snp_allow) : '0;

  // owner lookup from flops, the home for lines outside the window
  assign owner = line_in_window(owner_line, hbm_base) ? owner_table[line_region(owner_line)] :
      OwnerHome;

endinterface
