// ACL stash flops of every tuple. Each tuple's four entries form a ring that
// moves on by one entry in every clock, and the engine compares the entry at
// the head and may rewrite it as it wraps to the tail. The probe compares every
// entry wherever it sits, so the turning never hides a rule from a lookup.
module brl_acl_stash
  import brl_pkg::*;
#(
    localparam int TUPLE_INDEX_W = NUM_TUPLES > 1 ? $clog2(NUM_TUPLES) : 1,
    localparam int STASH_FREED_W = $clog2(STASH_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                         upd_stash_version,
    input logic     [TUPLE_INDEX_W-1:0] upd_stash_tuple,
    input acl_key_t                     upd_stash_key,

    output logic stash_upd_match,
    output logic stash_upd_free,
    output logic stash_upd_active,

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
  acl_key_t                                             head_key;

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

  // Head of the command tuple
  always_comb begin
    head_live = '0;
    head_key  = '0;
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      logic chosen;
      chosen = TUPLE_INDEX_W'(tuple) == upd_stash_tuple;
      head_live |= live_q[tuple][HEAD] & {2{chosen}};
      head_key |= body_q[tuple][HEAD].key & {$bits(acl_key_t) {chosen}};
    end
  end

  // Head compare
  assign stash_upd_match  = (head_live & inactive_live) != 2'b00 && head_key == upd_stash_key;
  assign stash_upd_free   = head_live == 2'b00;
  assign stash_upd_active = head_live[upd_stash_version];

  // Entries freed by cleanup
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
          logic [1:0] live;
          live = live_q[tuple][(entry+1)%STASH_ENTRIES];
          if (upd_stash_clean) begin
            live[!upd_stash_version] = live[upd_stash_version];
          end
          if (entry == TAIL && TUPLE_INDEX_W'(tuple) == upd_stash_tuple) begin
            if (upd_stash_add) begin
              live = inactive_live;
            end else if (upd_stash_delete) begin
              live = live & ~inactive_live;
            end
          end
          live_q[tuple][entry] <= live;
        end
      end
    end
  end

  // Rule bodies
  always_ff @(posedge clk) begin
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      for (int entry = 0; entry < TAIL; entry++) begin
        body_q[tuple][entry] <= body_q[tuple][entry+1];
      end
      if (upd_stash_add && TUPLE_INDEX_W'(tuple) == upd_stash_tuple) begin
        body_q[tuple][TAIL] <= '{
            key: upd_stash_key,
            prio: upd_stash_prio,
            rule: upd_stash_rule,
            action: upd_stash_action
        };
      end else begin
        body_q[tuple][TAIL] <= body_q[tuple][HEAD];
      end
    end
  end

endmodule
