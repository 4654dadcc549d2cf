// Barite-LPM top-level testbench
// The testbench drives rst_n from a task, and the DUT uses it as an asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module brl_tb;

  localparam realtime CLOCK_PERIOD = 2.5ns;

  logic clk;
  logic rst_n;
  longint watchdog_limit;

  logic cmd_tvalid;
  logic cmd_tready;
  logic [127:0] cmd_tdata;
  logic cmd_tlast;
  logic cpl_tvalid;
  logic cpl_tready;
  logic [63:0] cpl_tdata;
  logic cpl_tlast;

  logic axil_awvalid;
  logic axil_awready;
  logic [11:0] axil_awaddr;
  logic axil_wvalid;
  logic axil_wready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [11:0] axil_araddr;
  logic axil_rvalid;
  logic axil_rready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;

  logic req_valid;
  logic req_ready;
  logic [11:0] req_vrf;
  logic req_fam;
  logic [127:0] req_dst;
  logic [127:0] req_src;
  logic [15:0] req_sport;
  logic [15:0] req_dport;
  logic [7:0] req_proto;
  logic [5:0] req_dscp;
  logic [15:0] req_tag;

  logic res_valid;
  logic res_ready;
  logic [15:0] res_tag;
  logic res_route_hit;
  logic [19:0] res_nh;
  logic [7:0] res_len;
  logic res_acl_hit;
  logic [15:0] res_rule;
  logic [3:0] res_action;
  logic res_error;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    watchdog_limit = brl_ref_pkg::LARGE_BUILD ? 1_500_000 : 800_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
  end

  always @(posedge clk) begin
    if (u_sb.cycle > watchdog_limit) begin
      $display("watchdog: no end after %0d clocks", watchdog_limit);
      $display(
          "watchdog: commands %0d accepted %0d completed, %0d lookups waiting, cmd_tready %0d req_ready %0d",
          u_sb.accepted_seq, u_sb.completed_seq, u_sb.waiting.size(), cmd_tready, req_ready);
      $display("TEST FAILED");
      $finish;
    end
  end

  // req_ready may only move at a clock edge or with the reset, as it comes from registers
  // The edge time is written blocking so that a change later in the same time step sees it
  realtime last_edge_time;
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) last_edge_time = $realtime;
  /* verilator lint_on BLKSEQ */
  always @(req_ready) begin
    if (rst_n && $realtime != last_edge_time)
      u_sb.fail($sformatf(
                "req_ready changed %.2f ns after the clock edge", $realtime - last_edge_time));
  end

  // Driver and scoreboard counts, compared half a clock after both have moved
  bit count_mismatch_seen;
  initial count_mismatch_seen = 1'b0;
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (!count_mismatch_seen && (u_cmd.packets_accepted != u_sb.accepted_seq ||
                                 u_lookup.accepted != u_sb.lookups_accepted)) begin
      count_mismatch_seen = 1'b1;
      u_sb.fail($sformatf(
                "drivers counted %0d commands and %0d lookups, scoreboard %0d and %0d",
                u_cmd.packets_accepted,
                u_lookup.accepted,
                u_sb.accepted_seq,
                u_sb.lookups_accepted
                ));
    end
  end
  /* verilator lint_on BLKSEQ */

  // Asynchronous reset, asserted away from the clock edge
  task automatic reset_pulse(input int clocks = 5);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Split form, so that a test can drive every port in the first clock after the release
  task automatic reset_assert();
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
  endtask

  task automatic reset_release();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Starts high so that the first reset_pulse gives the DUT a real edge
  initial rst_n = 1'b1;

  brl_top u_dut (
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
      .axil_awvalid (axil_awvalid),
      .axil_awready (axil_awready),
      .axil_awaddr  (axil_awaddr),
      .axil_wvalid  (axil_wvalid),
      .axil_wready  (axil_wready),
      .axil_wdata   (axil_wdata),
      .axil_wstrb   (axil_wstrb),
      .axil_bvalid  (axil_bvalid),
      .axil_bready  (axil_bready),
      .axil_bresp   (axil_bresp),
      .axil_arvalid (axil_arvalid),
      .axil_arready (axil_arready),
      .axil_araddr  (axil_araddr),
      .axil_rvalid  (axil_rvalid),
      .axil_rready  (axil_rready),
      .axil_rdata   (axil_rdata),
      .axil_rresp   (axil_rresp),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_vrf      (req_vrf),
      .req_fam      (req_fam),
      .req_dst      (req_dst),
      .req_src      (req_src),
      .req_sport    (req_sport),
      .req_dport    (req_dport),
      .req_proto    (req_proto),
      .req_dscp     (req_dscp),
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

  brl_tb_cmd_bfm u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata (cmd_tdata),
      .cmd_tlast (cmd_tlast),
      .cpl_tvalid(cpl_tvalid),
      .cpl_tready(cpl_tready)
  );

  brl_tb_lookup_bfm u_lookup (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_vrf  (req_vrf),
      .req_fam  (req_fam),
      .req_dst  (req_dst),
      .req_src  (req_src),
      .req_sport(req_sport),
      .req_dport(req_dport),
      .req_proto(req_proto),
      .req_dscp (req_dscp),
      .req_tag  (req_tag),
      .res_ready(res_ready)
  );

  brl_tb_axil_bfm u_axil (
      .clk         (clk),
      .axil_awvalid(axil_awvalid),
      .axil_awready(axil_awready),
      .axil_awaddr (axil_awaddr),
      .axil_wvalid (axil_wvalid),
      .axil_wready (axil_wready),
      .axil_wdata  (axil_wdata),
      .axil_wstrb  (axil_wstrb),
      .axil_bvalid (axil_bvalid),
      .axil_bready (axil_bready),
      .axil_bresp  (axil_bresp),
      .axil_arvalid(axil_arvalid),
      .axil_arready(axil_arready),
      .axil_araddr (axil_araddr),
      .axil_rvalid (axil_rvalid),
      .axil_rready (axil_rready),
      .axil_rdata  (axil_rdata),
      .axil_rresp  (axil_rresp)
  );

  brl_tb_scoreboard u_sb (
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
      .axil_awready (axil_awready),
      .axil_wready  (axil_wready),
      .axil_bvalid  (axil_bvalid),
      .axil_arready (axil_arready),
      .axil_rvalid  (axil_rvalid),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_vrf      (req_vrf),
      .req_fam      (req_fam),
      .req_dst      (req_dst),
      .req_src      (req_src),
      .req_sport    (req_sport),
      .req_dport    (req_dport),
      .req_proto    (req_proto),
      .req_dscp     (req_dscp),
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

  brl_tests u_tests ();

endmodule
