// Assertions on the wiring of brl_top, bound into every instance
module brl_top_chk
  import brl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_sync_n,
    input logic     [NUM_TUPLES-1:0][1:0] aclupd_arb_valid,
    input acl_acc_t [           1:0]      aclupd_arb_acc,
    input logic     [NUM_TUPLES-1:0][1:0] arb_aclupd_grant
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_sync_n);

  // ACL bank requests held until granted. The access words bypass
  // brl_slot_arb, so its checker sees only the valids. One registered copy of
  // each way's access word serves every tuple, because a past value per tuple
  // and way cost more than the rest of this checker.
  logic     [NUM_TUPLES-1:0][1:0] waiting_q;
  acl_acc_t [           1:0]      acc_q;
  logic     [           1:0]      acc_same;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= aclupd_arb_valid & ~arb_aclupd_grant;
    end
  end

  always_ff @(posedge clk) begin
    acc_q <= aclupd_arb_acc;
  end

  assign acc_same[0] = aclupd_arb_acc[0] == acc_q[0];
  assign acc_same[1] = aclupd_arb_acc[1] == acc_q[1];

  for (genvar tuple = 0; tuple < NUM_TUPLES; tuple++) begin : g_tuple
    for (genvar way = 0; way < 2; way++) begin : g_way
      acl_request_held :
      assert property (waiting_q[tuple][way] |-> aclupd_arb_valid[tuple][way] && acc_same[way]);
    end
  end

endmodule

bind brl_top brl_top_chk u_brl_top_chk (.*);
