// ACL stash flops of every tuple, with the engine's compare of one tuple
module brl_acl_stash
  import brl_pkg::*;
#(
    localparam int TUPLE_IDX_W   = NUM_TUPLES > 1 ? $clog2(NUM_TUPLES) : 1,
    localparam int STASH_IDX_W   = $clog2(STASH_ENTRIES),
    localparam int STASH_FREED_W = $clog2(STASH_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                       upd_stash_version,
    input logic     [TUPLE_IDX_W-1:0] upd_stash_tuple,
    input acl_key_t                   upd_stash_key,

    output logic [STASH_ENTRIES-1:0] stash_upd_match,
    output logic [STASH_ENTRIES-1:0] stash_upd_free,
    output logic [STASH_ENTRIES-1:0] stash_upd_active,

    input logic                   upd_stash_add,
    input logic                   upd_stash_delete,
    input logic [STASH_IDX_W-1:0] upd_stash_index,
    input logic [     PRIO_W-1:0] upd_stash_prio,
    input logic [     RULE_W-1:0] upd_stash_rule,
    input logic [   ACTION_W-1:0] upd_stash_action,
    input logic                   upd_stash_clean,

    output logic [NUM_TUPLES-1:0][STASH_FREED_W-1:0] stash_upd_freed,
    output acl_stash_t [NUM_TUPLES-1:0] aclupd_probe_stash
);

  typedef struct packed {
    acl_key_t            key;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } stash_body_t;

  logic        [NUM_TUPLES-1:0][STASH_ENTRIES-1:0][1:0] live_q;
  stash_body_t [NUM_TUPLES-1:0][STASH_ENTRIES-1:0]      body_q;
  logic        [           1:0]                         inactive_live;

  assign inactive_live = upd_stash_version ? 2'b01 : 2'b10;

  // Probe view
  always_comb begin
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
        aclupd_probe_stash[tuple][entry] = '{
            live: live_q[tuple][entry],
            key: body_q[tuple][entry].key,
            prio: body_q[tuple][entry].prio,
            rule: body_q[tuple][entry].rule,
            action: body_q[tuple][entry].action
        };
      end
    end
  end

  // Compare for the command's tuple
  always_comb begin
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      stash_upd_match[entry] = (live_q[upd_stash_tuple][entry] & inactive_live) != 2'b00
                             && body_q[upd_stash_tuple][entry].key == upd_stash_key;
      stash_upd_free[entry] = live_q[upd_stash_tuple][entry] == 2'b00;
      stash_upd_active[entry] = live_q[upd_stash_tuple][entry][upd_stash_version];
    end
  end

  // Entries dead in the new active version
  always_comb begin
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      stash_upd_freed[tuple] = '0;
      for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
        if (live_q[tuple][entry][!upd_stash_version] && !live_q[tuple][entry][upd_stash_version]) begin
          stash_upd_freed[tuple] = stash_upd_freed[tuple] + 1'b1;
        end
      end
    end
  end

  // Live bits
  // A stage add sets only the inactive bit and a stage delete clears only it.
  // Cleanup copies the active bit into the inactive one in every entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (upd_stash_clean) begin
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
          live_q[tuple][entry][!upd_stash_version] <= live_q[tuple][entry][upd_stash_version];
        end
      end
    end else if (upd_stash_add) begin
      live_q[upd_stash_tuple][upd_stash_index] <= inactive_live;
    end else if (upd_stash_delete) begin
      live_q[upd_stash_tuple][upd_stash_index] <= live_q[upd_stash_tuple][upd_stash_index]
                                                 & ~inactive_live;
    end
  end

  // Rule bodies
  always_ff @(posedge clk) begin
    if (upd_stash_add) begin
      body_q[upd_stash_tuple][upd_stash_index] <= '{
          key: upd_stash_key,
          prio: upd_stash_prio,
          rule: upd_stash_rule,
          action: upd_stash_action
      };
    end
  end

endmodule
