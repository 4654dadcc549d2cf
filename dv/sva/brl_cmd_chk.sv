// Assertions for brl_cmd, bound into every instance
module brl_cmd_chk
  import brl_pkg::*;
#(
    parameter int ORDER_COUNT_W = 5,
    parameter int CPL_COUNT_W   = 2,
    parameter int ROUTE_COUNT_W = 3,
    parameter int ACL_COUNT_W   = 3
) (
    input logic clk,
    input logic rst_n,

    input logic         cmd_tvalid,
    input logic         cmd_tready,
    input logic [127:0] cmd_tdata,
    input logic         cmd_tlast,
    input logic         cpl_tvalid,
    input logic         cpl_tready,
    input logic [ 63:0] cpl_tdata,
    input logic         cpl_tlast,

    input logic        axil_awvalid,
    input logic        axil_awready,
    input logic [11:0] axil_awaddr,
    input logic        axil_wvalid,
    input logic        axil_wready,
    input logic [31:0] axil_wdata,
    input logic [ 3:0] axil_wstrb,
    input logic        axil_bvalid,
    input logic        axil_bready,
    input logic [ 1:0] axil_bresp,
    input logic        axil_arvalid,
    input logic        axil_arready,
    input logic [11:0] axil_araddr,
    input logic        axil_rvalid,
    input logic        axil_rready,
    input logic [31:0] axil_rdata,
    input logic [ 1:0] axil_rresp,

    input logic       cmd_lpmupd_valid,
    input route_cmd_t cmd_lpmupd_cmd,
    input logic       lpmupd_cmd_ready,
    input logic       lpmupd_cmd_done_valid,
    input status_e    lpmupd_cmd_done_status,
    input logic       cmd_lpmupd_done_ready,
    input logic       cmd_aclupd_valid,
    input acl_cmd_t   cmd_aclupd_cmd,
    input logic       aclupd_cmd_ready,
    input logic       aclupd_cmd_done_valid,
    input status_e    aclupd_cmd_done_status,
    input logic       cmd_aclupd_done_ready,

    input logic                     run_q,
    input logic                     packet_valid_q,
    input logic                     head_route,
    input logic                     head_acl,
    input logic [ORDER_COUNT_W-1:0] order_count,
    input logic [  CPL_COUNT_W-1:0] cpl_count,
    input logic [ROUTE_COUNT_W-1:0] route_count,
    input logic [  ACL_COUNT_W-1:0] acl_count
);

  localparam int SCOREBOARD_DEPTH = 64;
  localparam int SCOREBOARD_AW = $clog2(SCOREBOARD_DEPTH);
  localparam int ENGINE_COUNT_W = 8;

  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic [TAG_W-1:0]    tag;
    logic                bad_frame;
  } scoreboard_entry_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Packet scoreboard
  // Packets are framed here from the port alone, independently of the design.
  logic              [               2:0] beat_index_q;
  scoreboard_entry_t                      packet_q;
  scoreboard_entry_t                      packet_next;
  scoreboard_entry_t                      scoreboard_q       [SCOREBOARD_DEPTH];
  logic              [ SCOREBOARD_AW-1:0] scoreboard_write_q;
  logic              [ SCOREBOARD_AW-1:0] scoreboard_read_q;
  logic              [   SCOREBOARD_AW:0] scoreboard_count_q;
  scoreboard_entry_t                      scoreboard_head;
  logic                                   beat_accept;
  logic                                   packet_end;
  logic                                   cpl_leave;
  logic              [ENGINE_COUNT_W-1:0] route_taken_q;
  logic              [ENGINE_COUNT_W-1:0] acl_taken_q;
  logic                                   route_take;
  logic                                   route_done;
  logic                                   acl_take;
  logic                                   acl_done;

  function automatic logic [2:0] expected_beats(input logic [OPCODE_W-1:0] opcode);
    case (opcode)
      OP_ROUTE_ADD, OP_ROUTE_DEL: return 3'd2;
      OP_ACL_ADD, OP_ACL_DEL: return 3'd4;
      OP_ACL_COMMIT: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  assign beat_accept     = cmd_tvalid & cmd_tready;
  assign packet_end      = beat_accept & cmd_tlast;
  assign cpl_leave       = cpl_tvalid & cpl_tready;
  assign scoreboard_head = scoreboard_q[scoreboard_read_q];

  always_comb begin
    packet_next = packet_q;
    if (beat_index_q == '0) begin
      packet_next.opcode = cmd_tdata[7:0];
      packet_next.tag    = cmd_tdata[23:8];
    end
    packet_next.bad_frame = cmd_tlast &&
        (expected_beats(packet_next.opcode) != 3'(beat_index_q + 3'd1) || beat_index_q >= 3'd4);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q       <= '0;
      packet_q           <= '0;
      scoreboard_write_q <= '0;
      scoreboard_read_q  <= '0;
      scoreboard_count_q <= '0;
    end else begin
      if (beat_accept) begin
        packet_q <= packet_next;
        if (cmd_tlast) begin
          beat_index_q <= '0;
        end else if (beat_index_q != 3'd4) begin
          beat_index_q <= beat_index_q + 3'd1;
        end
      end

      if (packet_end) begin
        scoreboard_q[scoreboard_write_q] <= packet_next;
        scoreboard_write_q               <= scoreboard_write_q + 1'b1;
      end
      if (cpl_leave) begin
        scoreboard_read_q <= scoreboard_read_q + 1'b1;
      end
      if (packet_end != cpl_leave) begin
        scoreboard_count_q <= packet_end ? scoreboard_count_q + 1'b1 : scoreboard_count_q - 1'b1;
      end
    end
  end

  // Engine occupancy
  assign route_take = cmd_lpmupd_valid & lpmupd_cmd_ready;
  assign route_done = lpmupd_cmd_done_valid & cmd_lpmupd_done_ready;
  assign acl_take   = cmd_aclupd_valid & aclupd_cmd_ready;
  assign acl_done   = aclupd_cmd_done_valid & cmd_aclupd_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_taken_q <= '0;
      acl_taken_q   <= '0;
    end else begin
      if (route_take != route_done) begin
        route_taken_q <= route_take ? route_taken_q + 1'b1 : route_taken_q - 1'b1;
      end
      if (acl_take != acl_done) begin
        acl_taken_q <= acl_take ? acl_taken_q + 1'b1 : acl_taken_q - 1'b1;
      end
    end
  end

  // Nothing offered in reset
  // We check from the second rising edge of a reset, because a reset that is
  // already low at time zero gives the asynchronous reset no edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n && reset_seen |-> !cmd_tready && !cpl_tvalid && !axil_awready
      && !axil_wready && !axil_arready && !axil_bvalid && !axil_rvalid && !cmd_lpmupd_valid
      && !cmd_aclupd_valid);
  ready_after_init :
  assert property (cmd_tready |-> run_q);

  // Input protocol
  cmd_held :
  assert property (cmd_tvalid && !cmd_tready |=> cmd_tvalid && $stable(
      cmd_tdata
  ) && $stable(
      cmd_tlast
  ));
  aw_held :
  assert property (axil_awvalid && !axil_awready |=> axil_awvalid && $stable(axil_awaddr));
  w_held :
  assert property (axil_wvalid && !axil_wready |=> axil_wvalid && $stable(
      axil_wdata
  ) && $stable(
      axil_wstrb
  ));
  ar_held :
  assert property (axil_arvalid && !axil_arready |=> axil_arvalid && $stable(axil_araddr));
  route_done_held :
  assert property (lpmupd_cmd_done_valid && !cmd_lpmupd_done_ready |=>
      lpmupd_cmd_done_valid && $stable(
      lpmupd_cmd_done_status
  ));
  acl_done_held :
  assert property (aclupd_cmd_done_valid && !cmd_aclupd_done_ready |=>
      aclupd_cmd_done_valid && $stable(
      aclupd_cmd_done_status
  ));
  route_done_owned :
  assert property (lpmupd_cmd_done_valid |-> route_taken_q != '0);
  acl_done_owned :
  assert property (aclupd_cmd_done_valid |-> acl_taken_q != '0);

  // Output protocol
  cpl_held :
  assert property (cpl_tvalid && !cpl_tready |=> cpl_tvalid && $stable(cpl_tdata));
  cpl_format :
  assert property (cpl_tvalid |-> cpl_tlast && cpl_tdata[63:28] == '0);
  route_cmd_held :
  assert property (cmd_lpmupd_valid && !lpmupd_cmd_ready |=> cmd_lpmupd_valid && $stable(
      cmd_lpmupd_cmd
  ));
  acl_cmd_held :
  assert property (cmd_aclupd_valid && !aclupd_cmd_ready |=> cmd_aclupd_valid && $stable(
      cmd_aclupd_cmd
  ));
  b_held :
  assert property (axil_bvalid && !axil_bready |=> axil_bvalid && $stable(axil_bresp));
  r_held :
  assert property (axil_rvalid && !axil_rready |=> axil_rvalid && $stable(
      axil_rdata
  ) && $stable(
      axil_rresp
  ));
  write_one_at_a_time :
  assert property (axil_bvalid |-> !axil_awready && !axil_wready);
  read_one_at_a_time :
  assert property (axil_rvalid |-> !axil_arready);
  read_okay :
  assert property (axil_rvalid |-> axil_rresp == 2'b00);

  // Completion order
  route_done_at_head :
  assert property (cmd_lpmupd_done_ready |-> head_route);
  acl_done_at_head :
  assert property (cmd_aclupd_done_ready |-> head_acl);
  cpl_expected :
  assert property (cpl_tvalid |-> scoreboard_count_q != '0);
  cpl_in_order :
  assert property (cpl_leave |-> cpl_tdata[23:0] == {scoreboard_head.opcode, scoreboard_head.tag});
  bad_frame_invalid :
  assert property (cpl_leave && scoreboard_head.bad_frame |-> cpl_tdata[27:24] == STATUS_INVALID);
  nothing_lost :
  assert property (32'(scoreboard_count_q)
      == 32'(order_count) + 32'(cpl_count) + 32'(packet_valid_q));
  scoreboard_bound :
  assert property (scoreboard_count_q < (SCOREBOARD_AW + 1)'(SCOREBOARD_DEPTH));
  engine_queue_bound :
  assert property (32'(route_count) <= 32'(order_count) && 32'(acl_count) <= 32'(order_count));

  // Possible opcode and status pairs
  // A route delete never answers table full, because its arrays come from the
  // delete reserve of the allocator.
  function automatic logic pair_possible(input logic [OPCODE_W-1:0] opcode, input status_e status);
    unique case (opcode)
      OP_ROUTE_ADD, OP_ACL_ADD: return status != STATUS_NOT_FOUND;
      OP_ROUTE_DEL: return status inside {STATUS_OK, STATUS_NOT_FOUND, STATUS_INVALID};
      OP_ACL_DEL: return status inside {STATUS_OK, STATUS_NOT_FOUND, STATUS_INVALID};
      OP_ACL_COMMIT: return status inside {STATUS_OK, STATUS_INVALID};
      default: return status == STATUS_INVALID;
    endcase
  endfunction

  cpl_pair_possible :
  assert property (cpl_leave |-> pair_possible(cpl_tdata[23:16], status_e'(cpl_tdata[27:24])));

  // Completion cover points
  function automatic logic completes(input logic [OPCODE_W-1:0] opcode, input status_e status);
    return cpl_leave && cpl_tdata[23:16] == opcode && cpl_tdata[27:24] == status;
  endfunction

  cov_route_add_ok :
  cover property (completes(OP_ROUTE_ADD, STATUS_OK));
  cov_route_add_table_full :
  cover property (completes(OP_ROUTE_ADD, STATUS_TABLE_FULL));
  cov_route_add_duplicate :
  cover property (completes(OP_ROUTE_ADD, STATUS_DUPLICATE));
  cov_route_add_invalid :
  cover property (completes(OP_ROUTE_ADD, STATUS_INVALID));
  cov_route_del_ok :
  cover property (completes(OP_ROUTE_DEL, STATUS_OK));
  cov_route_del_not_found :
  cover property (completes(OP_ROUTE_DEL, STATUS_NOT_FOUND));
  cov_route_del_invalid :
  cover property (completes(OP_ROUTE_DEL, STATUS_INVALID));
  cov_acl_add_ok :
  cover property (completes(OP_ACL_ADD, STATUS_OK));
  cov_acl_add_table_full :
  cover property (completes(OP_ACL_ADD, STATUS_TABLE_FULL));
  cov_acl_add_duplicate :
  cover property (completes(OP_ACL_ADD, STATUS_DUPLICATE));
  cov_acl_add_invalid :
  cover property (completes(OP_ACL_ADD, STATUS_INVALID));
  cov_acl_del_ok :
  cover property (completes(OP_ACL_DEL, STATUS_OK));
  cov_acl_del_not_found :
  cover property (completes(OP_ACL_DEL, STATUS_NOT_FOUND));
  cov_acl_del_invalid :
  cover property (completes(OP_ACL_DEL, STATUS_INVALID));
  cov_acl_commit_ok :
  cover property (completes(OP_ACL_COMMIT, STATUS_OK));
  cov_acl_commit_invalid :
  cover property (completes(OP_ACL_COMMIT, STATUS_INVALID));

endmodule

bind brl_cmd brl_cmd_chk #(
    .ORDER_COUNT_W(ORDER_COUNT_W),
    .CPL_COUNT_W  (CPL_COUNT_W),
    .ROUTE_COUNT_W(ROUTE_COUNT_W),
    .ACL_COUNT_W  (ACL_COUNT_W)
) u_brl_cmd_chk (.*);
