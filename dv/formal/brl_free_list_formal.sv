// Formal harness of the route side of brl_top: no array handed out again while a lookup can read it
module brl_free_list_formal
  import brl_pkg::*;
(
    input logic clk,

    input logic         cmd_tvalid,
    input logic [127:0] cmd_tdata,
    input logic         cmd_tlast,
    input logic         cpl_tready,

    input logic              req_valid,
    input logic [ VRF_W-1:0] req_vrf,
    input logic [ADDR_W-1:0] req_dst,
    input logic [ TAG_W-1:0] req_tag,
    input logic              res_ready,

    input logic [ALLOC_BANK_W-1:0] watch_bank,
    input logic [ ALLOC_PTR_W-1:0] watch_ptr
);

  localparam int SLOTS = STG_RES_ACC + 1;
  localparam int MAX_LEN = 8;

  logic                          rst_n;
  logic                          started_q = 1'b0;

  logic                          cmd_tready;
  logic                          cpl_tvalid;
  logic       [            63:0] cpl_tdata;
  logic                          cpl_tlast;
  logic                          axil_awready;
  logic                          axil_wready;
  logic                          axil_bvalid;
  logic       [             1:0] axil_bresp;
  logic                          axil_arready;
  logic                          axil_rvalid;
  logic       [            31:0] axil_rdata;
  logic       [             1:0] axil_rresp;
  logic                          req_ready;
  logic                          res_valid;
  logic       [       TAG_W-1:0] res_tag;
  logic                          res_route_hit;
  logic       [        NH_W-1:0] res_nh;
  logic       [       LEN_W-1:0] res_len;
  logic                          res_acl_hit;
  logic       [      RULE_W-1:0] res_rule;
  logic       [    ACTION_W-1:0] res_action;
  logic                          res_error;

  logic                          first_beat_q;
  logic                          cmd_held_q;
  logic       [           127:0] cmd_data_q;
  logic                          cmd_last_q;
  logic       [ALLOC_BANK_W-1:0] watch_bank_q;
  logic       [ ALLOC_PTR_W-1:0] watch_ptr_q;
  alloc_req_t                    alloc_req_q;
  logic                          handout;
  logic                          handout_covers;
  logic       [       SLOTS-1:0] reused_q;
  logic                          node_read;
  logic                          res_read;

  // Reset in the first clock only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  brl_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_tvalid   (cmd_tvalid),
      .cmd_tready   (cmd_tready),
      .cmd_tdata    (cmd_tdata),
      .cmd_tlast    (cmd_tlast),
      .cpl_tvalid   (cpl_tvalid),
      .cpl_tready   (cpl_tready),
      .cpl_tdata    (cpl_tdata),
      .cpl_tlast    (cpl_tlast),
      .axil_awvalid (1'b0),
      .axil_awready (axil_awready),
      .axil_awaddr  ('0),
      .axil_wvalid  (1'b0),
      .axil_wready  (axil_wready),
      .axil_wdata   ('0),
      .axil_wstrb   ('0),
      .axil_bvalid  (axil_bvalid),
      .axil_bready  (1'b1),
      .axil_bresp   (axil_bresp),
      .axil_arvalid (1'b0),
      .axil_arready (axil_arready),
      .axil_araddr  ('0),
      .axil_rvalid  (axil_rvalid),
      .axil_rready  (1'b1),
      .axil_rdata   (axil_rdata),
      .axil_rresp   (axil_rresp),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_vrf      (req_vrf),
      .req_fam      (FAM_V4),
      .req_dst      (req_dst),
      .req_src      ('0),
      .req_sport    ('0),
      .req_dport    ('0),
      .req_proto    ('0),
      .req_dscp     ('0),
      .req_tag      (req_tag),
      .res_valid    (res_valid),
      .res_ready    (res_ready),
      .res_tag      (res_tag),
      .res_route_hit(res_route_hit),
      .res_nh       (res_nh),
      .res_len      (res_len),
      .res_acl_hit  (res_acl_hit),
      .res_rule     (res_rule),
      .res_action   (res_action),
      .res_error    (res_error)
  );

  // Commands: IPv4 route adds and deletes of up to /8 in VRF 0 and 1, framed
  // correctly and held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
      cmd_held_q   <= 1'b0;
    end else begin
      cmd_held_q <= cmd_tvalid & ~cmd_tready;
      cmd_data_q <= cmd_tdata;
      cmd_last_q <= cmd_tlast;
      if (cmd_tvalid && cmd_tready) begin
        first_beat_q <= cmd_tlast;
      end
    end
  end

  always_comb begin
    if (cmd_held_q) begin
      assume (cmd_tvalid && cmd_tdata == cmd_data_q && cmd_tlast == cmd_last_q);
    end
    if (cmd_tvalid && first_beat_q) begin
      assume (cmd_tdata[7:0] == OP_ROUTE_ADD || cmd_tdata[7:0] == OP_ROUTE_DEL);
      assume (!cmd_tlast && cmd_tdata[39:25] == '0 && cmd_tdata[47:40] == 8'd0);
      assume (cmd_tdata[63:56] <= 8'(MAX_LEN));
    end
    if (cmd_tvalid && !first_beat_q) begin
      assume (cmd_tlast);
    end
    assume (req_vrf <= VRF_W'(1));
  end

  // The watched granule is fixed for the whole trace
  always_ff @(posedge clk) begin
    watch_bank_q <= watch_bank;
    watch_ptr_q  <= watch_ptr;
  end

  always_comb assume (!started_q || (watch_bank == watch_bank_q && watch_ptr == watch_ptr_q));

  // Hand-outs of the watched granule
  always_ff @(posedge clk) begin
    if (u_top.lpmupd_alloc_req_valid && u_top.alloc_lpmupd_req_ready) begin
      alloc_req_q <= u_top.lpmupd_alloc_req;
    end
  end

  assign handout = u_top.alloc_lpmupd_rsp_valid & u_top.alloc_lpmupd_rsp.ok;
  assign handout_covers = handout && alloc_req_q.bank == watch_bank
      && watch_ptr >= u_top.alloc_lpmupd_rsp.ptr
      && watch_ptr < u_top.alloc_lpmupd_rsp.ptr + ALLOC_PTR_W'(alloc_req_q.size);

  // Every lookup or walk in the pipe, and the one entering, remembers whether
  // the watched granule was handed out since it entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reused_q <= '0;
    end else begin
      reused_q <= {reused_q[SLOTS-2:0], 1'b0} | {SLOTS{handout_covers}};
    end
  end

  // Reads of the watched granule
  always_comb begin
    node_read = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (watch_bank == ALLOC_BANK_W'(level) && u_top.u_lpm_pipe.node_access_valid[level]
          && ALLOC_PTR_W'(u_top.u_lpm_pipe.node_access_ptr[level]) == watch_ptr
          && reused_q[stg_level_acc(
              level
          )]) begin
        node_read = 1'b1;
      end
    end
    res_read = watch_bank == ALLOC_BANK_W'(RES_BANK) && u_top.u_lpm_pipe.res_read_s34
        && ALLOC_PTR_W'(u_top.u_lpm_pipe.best_s34.value[RES_SLOT_W-1:0]) == watch_ptr
        && reused_q[STG_RES_ACC];
  end

  always_comb begin
    if (rst_n) begin
      assert (!node_read);
      assert (!res_read);
    end
  end

endmodule
