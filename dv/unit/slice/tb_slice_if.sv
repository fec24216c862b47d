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

  // answer lanes toward the links, one per device
  logic [Devices-1:0] rsp_valid;
  rsp_msg_t [Devices-1:0] rsp;
  logic [Devices-1:0] rsp_with_data;
  data_t [Devices-1:0] rsp_data;
  logic [Devices-1:0] rsp_grant;

  // snoop lanes, one per device
  logic [Devices-1:0] snp_lane_valid;
  snp_msg_t [Devices-1:0] snp_lane;
  logic [Devices-1:0] snp_grant;

  // the snoop lanes at a glance for directed tests: the devices with a snoop on offer and the
  // message of the lowest such lane
  logic snp_valid;
  home_snp_t snp;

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

  // each link grants its lane in the offer's own cycle, with the credits the message needs
  assign rsp_grant = rsp_valid & rsp_allow & (~rsp_with_data | fdat_allow);
  assign snp_grant = snp_lane_valid & snp_allow;

  always_comb begin
    snp_valid = snp_lane_valid != '0;
    snp.mask = snp_lane_valid;
    snp.msg = '0;
    for (int d = Devices - 1; d >= 0; d--) begin
      if (snp_lane_valid[d]) begin
        snp.msg = snp_lane[d];
      end
    end
  end

  // owner lookup from flops, the home for lines outside the window
  assign owner = line_in_window(owner_line, hbm_base) ? owner_table[line_region(owner_line)] :
      OwnerHome;

endinterface
