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
  // brl_slot_arb, so its checker sees only the valids.
  for (genvar tuple = 0; tuple < NUM_TUPLES; tuple++) begin : g_tuple
    for (genvar way = 0; way < 2; way++) begin : g_way
      acl_request_held :
      assert property (aclupd_arb_valid[tuple][way] && !arb_aclupd_grant[tuple][way] |=>
          aclupd_arb_valid[tuple][way] && $stable(
          aclupd_arb_acc[way]
      ));
    end
  end

endmodule

bind brl_top brl_top_chk u_brl_top_chk (.*);
