// Formal harness of brl_acl_upd and brl_acl_probe: a live rule matches at every clock
module brl_acl_move_formal
  import brl_pkg::*;
#(
    parameter int KEY_BITS = 3
) (
    input logic                   clk,
    input logic                   cmd_offer,
    input acl_op_e                cmd_op,
    input logic    [KEY_BITS-1:0] cmd_key,
    input logic                   done_ready,
    input logic                   lookup_offer,
    input logic    [KEY_BITS-1:0] lookup_key,
    input logic    [KEY_BITS-1:0] watch_key
);

  localparam int COMPARE_STAGES = 5;

  logic                                rst_n;
  logic                                started_q = 1'b0;

  logic                                cmd_aclupd_valid;
  acl_cmd_t                            cmd_aclupd_cmd;
  logic                                aclupd_cmd_ready;
  logic                                aclupd_cmd_done_valid;
  status_e                             aclupd_cmd_done_status;
  logic                                cmd_aclupd_done_ready;
  logic        [  NUM_TUPLES-1:0][1:0] aclupd_arb_valid;
  acl_acc_t    [  NUM_TUPLES-1:0][1:0] aclupd_arb_acc;
  logic        [  NUM_TUPLES-1:0][1:0] arb_aclupd_grant;
  acl_bucket_t [  NUM_TUPLES-1:0][1:0] probe_aclupd_rdata;
  acl_mask_t   [  NUM_TUPLES-1:0]      aclupd_probe_mask;
  acl_stash_t  [  NUM_TUPLES-1:0]      aclupd_probe_stash;
  logic                                aclupd_version;
  logic                                aclupd_init_done;
  logic                                aclupd_busy;
  logic                                aclupd_cleanup;
  acl_stats_t                          aclupd_cmd_stats;
  intake_t                             key_probe_intake;
  logic        [    ACTION_W-1:0]      cmd_default_action;
  logic                                probe_arb_acl_use;
  logic        [  NUM_TUPLES-1:0][1:0] arb_probe_acl_valid;
  acl_acc_t    [  NUM_TUPLES-1:0][1:0] arb_probe_acl;
  acl_result_t                         probe_pipe_result;

  logic                                cmd_open_q;
  acl_op_e                             open_op_q;
  logic        [    KEY_BITS-1:0]      open_key_q;
  logic        [    KEY_BITS-1:0]      watch_key_q;
  logic                                version_q;
  logic        [             1:0]      live_q;
  logic                                lookup_accept;
  logic        [COMPARE_STAGES:1]      expect_q;

  // Reset in the first clock only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  brl_acl_upd u_upd (.*);
  brl_acl_probe u_probe (.*);

  // ACL bank slots, as brl_slot_arb gives them
  assign arb_aclupd_grant = aclupd_arb_valid & {NUM_TUPLES * 2{~probe_arb_acl_use}};
  assign arb_probe_acl_valid = arb_aclupd_grant;
  assign arb_probe_acl = aclupd_arb_acc;
  assign cmd_default_action = '0;

  // Commands, one at a time, into tuple 0. Every rule matches on the
  // destination port alone, and its rule index is its key.
  assign cmd_aclupd_valid = cmd_offer & aclupd_init_done & ~cmd_open_q;
  assign cmd_aclupd_done_ready = done_ready;

  always_comb begin
    cmd_aclupd_cmd                = '0;
    cmd_aclupd_cmd.op             = cmd_op;
    cmd_aclupd_cmd.key.dport      = 16'(cmd_key);
    cmd_aclupd_cmd.mask.dport_len = 5'd16;
    cmd_aclupd_cmd.prio           = 16'd1;
    cmd_aclupd_cmd.rule           = RULE_W'(cmd_key);
    cmd_aclupd_cmd.action         = 4'd1;
  end

  always_comb assume (cmd_op != acl_op_e'(2'd3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open_q <= 1'b0;
    end else if (cmd_aclupd_valid && aclupd_cmd_ready) begin
      cmd_open_q <= 1'b1;
      open_op_q  <= cmd_op;
      open_key_q <= cmd_key;
    end else if (aclupd_cmd_done_valid && cmd_aclupd_done_ready) begin
      cmd_open_q <= 1'b0;
    end
  end

  // Lookups sample the active version at intake, as brl_key does
  assign lookup_accept = lookup_offer & aclupd_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_probe_intake <= '0;
    end else begin
      key_probe_intake           <= '0;
      key_probe_intake.lookup    <= lookup_accept;
      key_probe_intake.req.dport <= 16'(lookup_key);
      key_probe_intake.version   <= aclupd_version;
    end
  end

  // The watched key is fixed for the whole trace
  always_ff @(posedge clk) watch_key_q <= watch_key;
  always_comb assume (!started_q || watch_key == watch_key_q);

  // Reference liveness of the watched rule per version. A completed add or
  // delete changes the inactive version. At a flip the new inactive version
  // takes the active one, which cleanup copies before the next command.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= '0;
      version_q <= 1'b0;
    end else begin
      version_q <= aclupd_version;
      if (aclupd_version != version_q) begin
        live_q[~aclupd_version] <= live_q[aclupd_version];
      end
      if (aclupd_cmd_done_valid && cmd_aclupd_done_ready && open_key_q == watch_key
          && aclupd_cmd_done_status == STATUS_OK) begin
        if (open_op_q == ACL_OP_ADD) begin
          live_q[~aclupd_version] <= 1'b1;
        end else if (open_op_q == ACL_OP_DEL) begin
          live_q[~aclupd_version] <= 1'b0;
        end
      end
    end
  end

  // Lookups of the watched key that must hit it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
    end else begin
      expect_q[1] <= key_probe_intake.lookup && key_probe_intake.req.dport == 16'(watch_key)
          && live_q[key_probe_intake.version];
      for (int stage = 2; stage <= COMPARE_STAGES; stage++) expect_q[stage] <= expect_q[stage-1];
    end
  end

  // Reach: a checked lookup while the engine executes a cuckoo path. Yosys
  // cannot name the engine's state constants from here, so we give their
  // encodings (ST_EXEC and ST_EXEC_WAIT).
  localparam logic [3:0] STATE_EXEC = 4'd11;
  localparam logic [3:0] STATE_EXEC_WAIT = 4'd12;

  always_comb begin
    if (rst_n) begin
      cover (expect_q[COMPARE_STAGES] && (u_upd.state_q == STATE_EXEC
          || u_upd.state_q == STATE_EXEC_WAIT));
    end
  end

  always_comb begin
    if (rst_n && expect_q[COMPARE_STAGES]) begin
      assert (u_probe.hit_s5 && u_probe.best_s5.rule == RULE_W'(watch_key));
    end
  end

endmodule
