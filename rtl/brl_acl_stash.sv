// ACL stash flops of every tuple. Each tuple's four entries form a ring that
// the engine can rotate by one entry per clock, and the engine compares and
// writes only the entry at the head of the ring. The probe compares every
// entry wherever it sits, so a rotation never hides a rule from a lookup.
module brl_acl_stash
  import brl_pkg::*;
#(
    localparam int TUPLE_IDX_W   = NUM_TUPLES > 1 ? $clog2(NUM_TUPLES) : 1,
    localparam int STASH_FREED_W = $clog2(STASH_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                       upd_stash_version,
    input logic     [TUPLE_IDX_W-1:0] upd_stash_tuple,
    input acl_key_t                   upd_stash_key,

    output logic stash_upd_match,
    output logic stash_upd_free,
    output logic stash_upd_active,

    input logic                upd_stash_rotate,
    input logic                upd_stash_add,
    input logic                upd_stash_delete,
    input logic [  PRIO_W-1:0] upd_stash_prio,
    input logic [  RULE_W-1:0] upd_stash_rule,
    input logic [ACTION_W-1:0] upd_stash_action,
    input logic                upd_stash_clean,

    output logic       [NUM_TUPLES-1:0][STASH_FREED_W-1:0] stash_upd_freed,
    output acl_stash_t [NUM_TUPLES-1:0]                    aclupd_probe_stash
);

  localparam int HEAD = 0;
  localparam int TAIL = STASH_ENTRIES - 1;

  typedef struct packed {
    acl_key_t            key;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } stash_body_t;

  logic        [NUM_TUPLES-1:0][STASH_ENTRIES-1:0][1:0] live_q;
  stash_body_t [NUM_TUPLES-1:0][STASH_ENTRIES-1:0]      body_q;
  logic        [           1:0]                         inactive_live;
  logic        [           1:0]                         head_live;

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

  // Head of the command's tuple
  assign head_live = live_q[upd_stash_tuple][HEAD];
  assign stash_upd_match  = (head_live & inactive_live) != 2'b00
                          && body_q[upd_stash_tuple][HEAD].key == upd_stash_key;
  assign stash_upd_free = head_live == 2'b00;
  assign stash_upd_active = head_live[upd_stash_version];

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
    end else if (upd_stash_rotate) begin
      for (int entry = 0; entry < TAIL; entry++) begin
        live_q[upd_stash_tuple][entry] <= live_q[upd_stash_tuple][entry+1];
      end
      live_q[upd_stash_tuple][TAIL] <= live_q[upd_stash_tuple][HEAD];
    end else if (upd_stash_add) begin
      live_q[upd_stash_tuple][HEAD] <= inactive_live;
    end else if (upd_stash_delete) begin
      live_q[upd_stash_tuple][HEAD] <= head_live & ~inactive_live;
    end
  end

  // Rule bodies
  always_ff @(posedge clk) begin
    if (upd_stash_rotate) begin
      for (int entry = 0; entry < TAIL; entry++) begin
        body_q[upd_stash_tuple][entry] <= body_q[upd_stash_tuple][entry+1];
      end
      body_q[upd_stash_tuple][TAIL] <= body_q[upd_stash_tuple][HEAD];
    end else if (upd_stash_add) begin
      body_q[upd_stash_tuple][HEAD] <= '{
          key: upd_stash_key,
          prio: upd_stash_prio,
          rule: upd_stash_rule,
          action: upd_stash_action
      };
    end
  end

endmodule
