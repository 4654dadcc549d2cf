// ACL classification path. Every lookup masks its key with each tuple's mask,
// hashes it to one bucket per way, and reads both ways of every tuple in cycle 1
// while the stash is compared in that same clock. We compare keys in two halves
// over two clocks, keep one match per tuple, pick the highest priority over all
// tuples in two more clocks, and delay the answer to the merge stage.
module brl_acl_probe
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Walk fields and the tag belong to the route path and are not needed here.
    input intake_t key_probe_intake,
    // verilator lint_on UNUSEDSIGNAL

    input acl_mask_t  [NUM_TUPLES-1:0] aclupd_probe_mask,
    input acl_stash_t [NUM_TUPLES-1:0] aclupd_probe_stash,
    input logic       [  ACTION_W-1:0] cmd_default_action,

    output logic                              probe_arb_acl_use,
    input  logic        [NUM_TUPLES-1:0][1:0] arb_probe_acl_valid,
    input  acl_acc_t    [NUM_TUPLES-1:0][1:0] arb_probe_acl,
    output acl_bucket_t [NUM_TUPLES-1:0][1:0] probe_aclupd_rdata,

    output acl_result_t probe_pipe_result
);

  localparam int ACL_WAYS = 2;
  localparam int KEY_W = $bits(acl_key_t);
  localparam int CHUNK_W = 32;
  localparam int KEY_CHUNKS = (KEY_W + CHUNK_W - 1) / CHUNK_W;
  localparam int PADDED_KEY_W = KEY_CHUNKS * CHUNK_W;
  localparam int TUPLE_OPTIONS = ACL_WAYS * ACL_ENTRIES + 1;
  localparam int GROUP_SIZE = 4;
  localparam int GROUPS = NUM_TUPLES / GROUP_SIZE;
  localparam int STG_LAST_COMPARE = STG_ACL_ACC + 2;
  localparam int STG_RESULT = STG_ACL_ACC + 5;
  localparam int DELAY_STAGES = STG_MERGE - STG_RESULT + 1;

  typedef struct packed {
    logic [KEY_CHUNKS-1:0] chunk_equal;
    logic                  live;
    logic [PRIO_W-1:0]     prio;
    logic [RULE_W-1:0]     rule;
    logic [ACTION_W-1:0]   action;
  } candidate_t;

  typedef struct packed {
    logic                hit;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } match_t;

  typedef match_t [TUPLE_OPTIONS-1:0] options_t;
  typedef match_t [GROUP_SIZE-1:0] group_t;

  // Build checks
  if (STG_ACL_ACC != 1) begin : g_bad_access_stage
    $error("brl_acl_probe expects the ACL banks to be read in cycle 1");
  end
  if (NUM_TUPLES % GROUP_SIZE != 0 || GROUPS < 1 || GROUPS > GROUP_SIZE) begin : g_bad_tuples
    $error("brl_acl_probe reduces 4 to 16 tuples in groups of four");
  end
  if (STG_LAST_COMPARE > STG_ACL_ACC + ACL_DRAIN_CLOCKS || STG_RESULT > STG_MERGE) begin : g_bad_stages
    $error("brl_acl_probe stages do not fit the stage plan");
  end

  function automatic candidate_t compare_entry(input acl_entry_t entry, input acl_key_t masked_key,
                                               input logic version);
    logic       [PADDED_KEY_W-1:0] difference;
    candidate_t                    candidate;
    difference = PADDED_KEY_W'(entry.key ^ masked_key);
    for (int chunk = 0; chunk < KEY_CHUNKS; chunk++) begin
      candidate.chunk_equal[chunk] = ~|difference[chunk*CHUNK_W+:CHUNK_W];
    end
    candidate.live   = entry.live[version];
    candidate.prio   = entry.prio;
    candidate.rule   = entry.rule;
    candidate.action = entry.action;
    return candidate;
  endfunction

  function automatic match_t resolve(input candidate_t candidate);
    match_t match;
    match.hit    = candidate.live & (&candidate.chunk_equal);
    match.prio   = candidate.prio;
    match.rule   = candidate.rule;
    match.action = candidate.action;
    return match;
  endfunction

  // Only copies of one rule can match inside a tuple, so any hit will do
  function automatic match_t first_hit(input options_t options);
    match_t picked;
    picked = '0;
    for (int option = TUPLE_OPTIONS - 1; option >= 0; option--) begin
      if (options[option].hit) begin
        picked = options[option];
      end
    end
    return picked;
  endfunction

  // Every pair is compared at once, and the lower tuple wins a tie. The pair
  // order is a total order, so exactly one hit wins when there is any.
  function automatic match_t best_of_group(input group_t group);
    logic   [GROUP_SIZE-1:0][GROUP_SIZE-1:0] at_least;
    logic   [GROUP_SIZE-1:0]                 wins;
    match_t                                  best;
    at_least = '0;
    for (int low = 0; low < GROUP_SIZE; low++) begin
      for (int high = low + 1; high < GROUP_SIZE; high++) begin
        at_least[low][high] = group[low].prio >= group[high].prio;
      end
    end

    for (int member = 0; member < GROUP_SIZE; member++) begin
      wins[member] = group[member].hit;
      for (int other = 0; other < GROUP_SIZE; other++) begin
        if (other > member) begin
          wins[member] &= ~group[other].hit | at_least[member][other];
        end else if (other < member) begin
          wins[member] &= ~group[other].hit | ~at_least[other][member];
        end
      end
    end

    best = '0;
    for (int member = 0; member < GROUP_SIZE; member++) begin
      if (wins[member]) begin
        best = best | group[member];
      end
    end
    return best;
  endfunction

  logic                                                              probe_valid_s0;
  acl_key_t                                                          lookup_key_s0;
  logic       [  NUM_TUPLES-1:0][     ACL_WAYS-1:0][     ACL_AW-1:0] bucket_addr_s0;

  logic                                                              probe_valid_s1;
  acl_key_t                                                          key_s1;
  logic                                                              version_s1;
  acl_mask_t  [  NUM_TUPLES-1:0]                                     mask_s1;
  logic       [  NUM_TUPLES-1:0][     ACL_WAYS-1:0][     ACL_AW-1:0] bucket_addr_s1;
  candidate_t [  NUM_TUPLES-1:0][STASH_ENTRIES-1:0]                  stash_candidate_s1;

  logic                                                              probe_valid_s2;
  acl_key_t                                                          key_s2;
  logic                                                              version_s2;
  acl_mask_t  [  NUM_TUPLES-1:0]                                     mask_s2;
  candidate_t [  NUM_TUPLES-1:0][STASH_ENTRIES-1:0]                  stash_candidate_s2;
  candidate_t [  NUM_TUPLES-1:0][     ACL_WAYS-1:0][ACL_ENTRIES-1:0] bank_candidate_s2;
  match_t     [  NUM_TUPLES-1:0]                                     stash_best_s2;

  logic                                                              probe_valid_s3;
  candidate_t [  NUM_TUPLES-1:0][     ACL_WAYS-1:0][ACL_ENTRIES-1:0] bank_candidate_s3;
  match_t     [  NUM_TUPLES-1:0]                                     stash_best_s3;
  options_t   [  NUM_TUPLES-1:0]                                     tuple_options_s3;
  match_t     [  NUM_TUPLES-1:0]                                     tuple_best_s3;

  logic                                                              probe_valid_s4;
  match_t     [  NUM_TUPLES-1:0]                                     tuple_best_s4;
  match_t     [      GROUPS-1:0]                                     group_best_s4;

  logic                                                              probe_valid_s5;
  match_t     [      GROUPS-1:0]                                     group_best_s5;
  group_t                                                            finalists_s5;
  // verilator lint_off UNUSEDSIGNAL
  // The winner's priority is not needed past the reduction.
  match_t                                                            best_s5;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                              hit_s5;

  logic       [DELAY_STAGES-1:0]                                     delay_hit_q;
  logic       [DELAY_STAGES-1:0][       RULE_W-1:0]                  delay_rule_q;
  logic       [DELAY_STAGES-1:0][     ACTION_W-1:0]                  delay_action_q;

  // Stage valids
  assign probe_valid_s0    = key_probe_intake.lookup & ~key_probe_intake.vrf_err;
  assign probe_arb_acl_use = probe_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_valid_s1 <= 1'b0;
      probe_valid_s2 <= 1'b0;
      probe_valid_s3 <= 1'b0;
      probe_valid_s4 <= 1'b0;
      probe_valid_s5 <= 1'b0;
    end else begin
      probe_valid_s1 <= probe_valid_s0;
      probe_valid_s2 <= probe_valid_s1;
      probe_valid_s3 <= probe_valid_s2;
      probe_valid_s4 <= probe_valid_s3;
      probe_valid_s5 <= probe_valid_s4;
    end
  end

  // Cycle 0: lookup key
  always_comb begin
    lookup_key_s0.vrf   = key_probe_intake.req.vrf;
    lookup_key_s0.fam   = key_probe_intake.req.fam;
    lookup_key_s0.src   = key_probe_intake.req.src;
    lookup_key_s0.dst   = key_probe_intake.req.dst;
    lookup_key_s0.sport = key_probe_intake.req.sport;
    lookup_key_s0.dport = key_probe_intake.req.dport;
    lookup_key_s0.proto = key_probe_intake.req.proto;
    lookup_key_s0.dscp  = key_probe_intake.req.dscp;
  end

  // Per tuple masking, banks and compares
  for (genvar tuple = 0; tuple < NUM_TUPLES; tuple++) begin : g_tuple
    acl_key_t masked_key_s0;
    acl_key_t masked_key_s1;
    acl_key_t masked_key_s2;
    options_t stash_options_s2;

    assign masked_key_s0 = acl_apply_mask(lookup_key_s0, aclupd_probe_mask[tuple]);

    // Cycle 1: stash compare, first half
    // The stash is compared in the clock the banks sample their address. A rule
    // moving between a bucket and the stash is then seen in one place or both,
    // never in neither.
    assign masked_key_s1 = acl_apply_mask(key_s1, mask_s1[tuple]);

    for (genvar entry = 0; entry < STASH_ENTRIES; entry++) begin : g_stash
      assign stash_candidate_s1[tuple][entry] = compare_entry(
          aclupd_probe_stash[tuple][entry], masked_key_s1, version_s1
      );
      assign stash_options_s2[entry] = resolve(stash_candidate_s2[tuple][entry]);
    end

    // Cycle 2: stash compare, second half
    assign stash_options_s2[TUPLE_OPTIONS-1:STASH_ENTRIES] = '0;
    assign stash_best_s2[tuple] = first_hit(stash_options_s2);

    // Cycle 2: bucket compare, first half
    // The masked key is rebuilt from flops while the macros read, which costs less
    // than carrying one masked key per tuple.
    assign masked_key_s2 = acl_apply_mask(key_s2, mask_s2[tuple]);

    for (genvar way = 0; way < ACL_WAYS; way++) begin : g_way
      logic              bank_enable;
      logic              bank_write;
      logic [ACL_AW-1:0] bank_addr;

      assign bucket_addr_s0[tuple][way] = acl_hash(masked_key_s0, 1'(way));

      // Cycle 1: bank access
      assign bank_enable = probe_valid_s1 | arb_probe_acl_valid[tuple][way];
      assign bank_write  = ~probe_valid_s1 & arb_probe_acl_valid[tuple][way]
                         & arb_probe_acl[tuple][way].we;
      assign bank_addr   = probe_valid_s1 ? bucket_addr_s1[tuple][way]
                                          : arb_probe_acl[tuple][way].addr;

      brl_ram_1rw #(
          .DEPTH(ACL_BUCKETS),
          .WIDTH($bits(acl_bucket_t))
      ) u_bank (
          .clk  (clk),
          .en   (bank_enable),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(arb_probe_acl[tuple][way].wdata),
          .rdata(probe_aclupd_rdata[tuple][way])
      );

      for (genvar entry = 0; entry < ACL_ENTRIES; entry++) begin : g_entry
        assign bank_candidate_s2[tuple][way][entry] = compare_entry(
            probe_aclupd_rdata[tuple][way][entry], masked_key_s2, version_s2
        );
        assign tuple_options_s3[tuple][way*ACL_ENTRIES+entry] = resolve(
            bank_candidate_s3[tuple][way][entry]
        );
      end
    end

    // Cycle 3: bucket compare, second half, and one match per tuple
    assign tuple_options_s3[tuple][TUPLE_OPTIONS-1] = stash_best_s3[tuple];
    assign tuple_best_s3[tuple] = first_hit(tuple_options_s3[tuple]);
  end

  // Pipeline registers
  // The masks travel with the key, so the compares use the mask that chose the
  // buckets even if the engine sets a new mask meanwhile.
  always_ff @(posedge clk) begin
    if (probe_valid_s0) begin
      key_s1         <= lookup_key_s0;
      version_s1     <= key_probe_intake.version;
      mask_s1        <= aclupd_probe_mask;
      bucket_addr_s1 <= bucket_addr_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid_s1) begin
      key_s2             <= key_s1;
      version_s2         <= version_s1;
      mask_s2            <= mask_s1;
      stash_candidate_s2 <= stash_candidate_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid_s2) begin
      bank_candidate_s3 <= bank_candidate_s2;
      stash_best_s3     <= stash_best_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid_s3) begin
      tuple_best_s4 <= tuple_best_s3;
    end
  end

  // Cycle 4: best of each group of four tuples
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_best_s4[group] = best_of_group(tuple_best_s4[group*GROUP_SIZE+:GROUP_SIZE]);
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid_s4) begin
      group_best_s5 <= group_best_s4;
    end
  end

  // Cycle 5: best of the groups
  always_comb begin
    finalists_s5 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      finalists_s5[group] = group_best_s5[group];
    end
  end

  assign best_s5 = best_of_group(finalists_s5);
  assign hit_s5  = probe_valid_s5 & best_s5.hit;

  // Delay line to the merge stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_hit_q <= '0;
    end else begin
      delay_hit_q <= {delay_hit_q[DELAY_STAGES-2:0], hit_s5};
    end
  end

  always_ff @(posedge clk) begin
    if (hit_s5) begin
      delay_rule_q[0]   <= best_s5.rule;
      delay_action_q[0] <= best_s5.action;
    end
    for (int stage = 1; stage < DELAY_STAGES; stage++) begin
      if (delay_hit_q[stage-1]) begin
        delay_rule_q[stage]   <= delay_rule_q[stage-1];
        delay_action_q[stage] <= delay_action_q[stage-1];
      end
    end
  end

  // Result in cycle 35
  // A miss takes the default action current in the merge cycle.
  always_comb begin
    probe_pipe_result.acl_hit = delay_hit_q[DELAY_STAGES-1];
    if (delay_hit_q[DELAY_STAGES-1]) begin
      probe_pipe_result.rule   = delay_rule_q[DELAY_STAGES-1];
      probe_pipe_result.action = delay_action_q[DELAY_STAGES-1];
    end else begin
      probe_pipe_result.rule   = '0;
      probe_pipe_result.action = cmd_default_action;
    end
  end

endmodule
