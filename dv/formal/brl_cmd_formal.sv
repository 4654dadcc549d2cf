// Formal harness of brl_cmd with both engines as free in-order responders
module brl_cmd_formal
  import brl_pkg::*;
(
    input logic clk,

    input logic         cmd_tvalid,
    input logic [127:0] cmd_tdata,
    input logic         cmd_tlast,
    input logic         cpl_tready,

    input logic        axil_awvalid,
    input logic [11:0] axil_awaddr,
    input logic        axil_wvalid,
    input logic [31:0] axil_wdata,
    input logic [ 3:0] axil_wstrb,
    input logic        axil_bready,
    input logic        axil_arvalid,
    input logic [11:0] axil_araddr,
    input logic        axil_rready,

    input logic    lpmupd_cmd_ready,
    input logic    lpmupd_done_offer,
    input status_e lpmupd_cmd_done_status,
    input logic    aclupd_cmd_ready,
    input logic    aclupd_done_offer,
    input status_e aclupd_cmd_done_status,

    input logic              init_done,
    input logic              key_cmd_lookup_strobe,
    input logic              key_cmd_walk_strobe,
    input logic              arb_cmd_bubble_strobe,
    input logic              lpmupd_busy,
    input logic              aclupd_busy,
    input logic              aclupd_cleanup,
    input logic              aclupd_version,
    input lpm_stats_t        lpmupd_cmd_stats,
    input acl_stats_t        aclupd_cmd_stats,
    input alloc_free_words_t alloc_cmd_free_words,
    input alloc_class_t      alloc_cmd_largest_class
);

  localparam int COUNT_W = 6;
  localparam int MARK_BIT = 8;

  logic                      rst_n;
  logic                      started_q = 1'b0;

  logic                      cmd_tready;
  logic                      cpl_tvalid;
  logic       [        63:0] cpl_tdata;
  logic                      cpl_tlast;
  logic                      axil_awready;
  logic                      axil_wready;
  logic                      axil_bvalid;
  logic       [         1:0] axil_bresp;
  logic                      axil_arready;
  logic                      axil_rvalid;
  logic       [        31:0] axil_rdata;
  logic       [         1:0] axil_rresp;
  logic                      cmd_lpmupd_valid;
  route_cmd_t                cmd_lpmupd_cmd;
  logic                      lpmupd_cmd_done_valid;
  logic                      cmd_lpmupd_done_ready;
  logic                      cmd_aclupd_valid;
  acl_cmd_t                  cmd_aclupd_cmd;
  logic                      aclupd_cmd_done_valid;
  logic                      cmd_aclupd_done_ready;
  logic       [ACTION_W-1:0] cmd_default_action;

  logic                      first_beat_q;
  logic                      beat_accept;
  logic                      packet_end;
  logic                      cpl_leave;
  logic                      marked_start;
  logic                      marked_end;
  logic                      marked_leave;
  logic                      mark_open_q;
  logic                      mark_in_q;
  logic                      mark_out_q;
  logic       [ COUNT_W-1:0] outstanding_q;
  logic       [ COUNT_W-1:0] ahead_q;
  logic       [ COUNT_W-1:0] route_pending_q;
  logic       [ COUNT_W-1:0] acl_pending_q;

  // Reset in the first clock only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  brl_cmd u_cmd (.*);

  // Engines. Each finishes the commands it took in the order it took them, and
  // only those, after any number of clocks.
  assign lpmupd_cmd_done_valid = lpmupd_done_offer & (route_pending_q != '0);
  assign aclupd_cmd_done_valid = aclupd_done_offer & (acl_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_pending_q <= '0;
      acl_pending_q   <= '0;
    end else begin
      route_pending_q <= route_pending_q + COUNT_W'(cmd_lpmupd_valid & lpmupd_cmd_ready)
          - COUNT_W'(lpmupd_cmd_done_valid & cmd_lpmupd_done_ready);
      acl_pending_q <= acl_pending_q + COUNT_W'(cmd_aclupd_valid & aclupd_cmd_ready)
          - COUNT_W'(aclupd_cmd_done_valid & cmd_aclupd_done_ready);
    end
  end

  // Packets. Bit 0 of the tag marks one packet of the solver's choice.
  assign beat_accept  = cmd_tvalid & cmd_tready;
  assign packet_end   = beat_accept & cmd_tlast;
  assign cpl_leave    = cpl_tvalid & cpl_tready;
  assign marked_start = beat_accept & first_beat_q & cmd_tdata[MARK_BIT];
  assign marked_end   = packet_end & (mark_open_q | marked_start);
  assign marked_leave = cpl_leave & cpl_tdata[0];

  always_comb assume (!(marked_start && (mark_open_q || mark_in_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q  <= 1'b1;
      mark_open_q   <= 1'b0;
      mark_in_q     <= 1'b0;
      mark_out_q    <= 1'b0;
      outstanding_q <= '0;
      ahead_q       <= '0;
    end else begin
      if (beat_accept) begin
        first_beat_q <= cmd_tlast;
      end
      if (marked_end) begin
        mark_open_q <= 1'b0;
        mark_in_q   <= 1'b1;
        ahead_q     <= outstanding_q - COUNT_W'(cpl_leave);
      end else begin
        if (marked_start) begin
          mark_open_q <= 1'b1;
        end
        if (cpl_leave && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (marked_leave) begin
        mark_out_q <= 1'b1;
      end
      outstanding_q <= outstanding_q + COUNT_W'(packet_end) - COUNT_W'(cpl_leave);
    end
  end

  // Every packet completes once, in order
  always_comb begin
    if (rst_n) begin
      assert (!cpl_leave || outstanding_q != '0);
      assert (!marked_leave || (mark_in_q && !mark_out_q && ahead_q == '0));
      assert (!(cpl_leave && mark_in_q && !mark_out_q && ahead_q == '0) || marked_leave);
    end
  end

endmodule
