// ACL tests

static function automatic acl_mask_t make_mask(bit vrf_exact, int src_len, int dst_len, int sport_len,
                                        int dport_len, bit proto_exact, bit dscp_exact);
  acl_mask_t mask;
  mask.vrf_exact = vrf_exact;
  mask.src_len = 8'(src_len);
  mask.dst_len = 8'(dst_len);
  mask.sport_len = 5'(sport_len);
  mask.dport_len = 5'(dport_len);
  mask.proto_exact = proto_exact;
  mask.dscp_exact = dscp_exact;
  return mask;
endfunction

static function automatic acl_key_t make_key(bit [11:0] vrf, bit fam, bit [127:0] src, bit [127:0] dst,
                                      bit [15:0] sport, bit [15:0] dport, bit [7:0] proto,
                                      bit [5:0] dscp);
  acl_key_t key;
  key.vrf   = vrf;
  key.fam   = fam;
  key.src   = src;
  key.dst   = dst;
  key.sport = sport;
  key.dport = dport;
  key.proto = proto;
  key.dscp  = dscp;
  return key;
endfunction

static function automatic acl_key_t random_v4_key();
  return make_key(
      12'($urandom_range(
          NUM_VRF - 1
      )),
      V4,
      {
        96'b0, $urandom()
      },
      {
        96'b0, $urandom()
      },
      16'($urandom()),
      16'($urandom()),
      8'($urandom()),
      6'($urandom())
  );
endfunction

static task automatic test_acl_basic();
  acl_mask_t mask_v4;
  acl_mask_t mask_any;
  acl_mask_t mask_wide;
  acl_mask_t mask_v6;
  acl_key_t key_a;
  acl_key_t key_b;
  acl_key_t key_c;
  acl_key_t key_wide;
  acl_key_t probe;
  int seq;

  start();
  reg_write(REG_CONTROL, 32'h9);
  brl_tb.u_cmd.gap_max = 1;
  fork
    lookup_stream();
  join_none

  mask_v4 = make_mask(1, 24, 16, 0, 16, 1, 0);
  mask_any = make_mask(0, 0, 8, 8, 12, 0, 0);
  mask_wide = make_mask(1, 128, 128, 16, 16, 1, 1);
  mask_v6 = make_mask(0, 48, 64, 0, 0, 1, 0);
  key_a = make_key(3, V4, v4(10, 0, 1, 7), v4(192, 168, 5, 9), 1234, 80, 6, 10);
  key_b = key_a;
  key_c = make_key(3, V4, v4(10, 0, 1, 7), v4(10, 200, 5, 9), 1234, 80, 17, 0);

  // Staged rules stay invisible until the commit
  acl_stage(.tuple(0), .key(key_a), .mask(mask_v4), .prio(100), .rule(16'h000A), .action(1));
  acl_stage(.tuple(1), .key(key_b), .mask(mask_any), .prio(100), .rule(16'h000B), .action(2));
  acl_stage(.tuple(1), .key(key_c), .mask(mask_any), .prio(50), .rule(16'h000C), .action(3));
  wait_commands();
  expect_acl(key_a, 0, 0, 9);
  acl_commit();
  wait_commands();

  // Equal priority goes to the lower tuple
  expect_acl(key_a, 1, 16'h000A, 1);
  probe = key_a;
  probe.vrf = 4;
  expect_acl(probe, 1, 16'h000B, 2);
  probe.sport = 16'h04FF;
  expect_acl(probe, 1, 16'h000B, 2);
  probe.sport = 16'h05D2;
  expect_acl(probe, 0, 0, 9);
  probe = key_a;
  probe.src[7:0] = 8'hEE;
  probe.dst[15:0] = 16'h1234;
  probe.src[127:32] = {3{$urandom()}};
  expect_acl(probe, 1, 16'h000A, 1);
  probe.dscp = 6'h3F;
  expect_acl(probe, 1, 16'h000A, 1);
  probe.proto = 17;
  expect_acl(probe, 1, 16'h000B, 2);
  expect_acl(key_c, 1, 16'h000C, 3);
  probe = key_a;
  probe.fam = V6;
  probe.src = probe.src << 96;
  probe.dst = probe.dst << 96;
  expect_acl(probe, 0, 0, 9);

  // Widest IPv6 rule through the four-beat command
  key_wide = make_key(12'(NUM_VRF - 1), V6, '1, '1, 16'hFFFF, 16'hFFFF, 8'hFF, 6'h3F);
  acl_stage(.tuple(2), .key(key_wide), .mask(mask_wide), .prio(16'hFFFF), .rule(16'hFFFF),
            .action(4'hF));
  key_wide = make_key(
      12'(NUM_VRF - 2),
      V6,
      128'h2001_0db8_1111_2222_3333_4444_5555_6666,
      128'hfe80_0000_0000_0000_0123_4567_89ab_cdef,
      16'h8001,
      16'h0016,
      8'd58,
      6'h2E
  );
  acl_stage(.tuple(2), .key(key_wide), .mask(mask_wide), .prio(16'h7FFF), .rule(16'h1234),
            .action(4'h7));
  acl_stage(.tuple(3), .key(key_wide), .mask(mask_v6), .prio(16'h7000), .rule(16'h0003),
            .action(4'h3));
  acl_commit();
  wait_commands();
  expect_acl(make_key(12'(NUM_VRF - 1), V6, '1, '1, 16'hFFFF, 16'hFFFF, 8'hFF, 6'h3F), 1, 16'hFFFF,
             4'hF);
  expect_acl(key_wide, 1, 16'h1234, 4'h7);
  probe = key_wide;
  probe.src[0] = ~probe.src[0];
  expect_acl(probe, 1, 16'h0003, 4'h3);
  probe.dst[64] = ~probe.dst[64];
  expect_acl(probe, 0, 0, 9);
  probe = key_wide;
  probe.dscp = 0;
  probe.vrf = 0;
  probe.sport = 0;
  expect_acl(probe, 1, 16'h0003, 4'h3);

  // Status of repeated, absent and mismatched stage commands
  acl_stage(.tuple(0), .key(key_a), .mask(mask_v4), .prio(7), .rule(16'h0077), .action(7));
  seq = last_seq();
  expect_status(seq, ST_DUPLICATE, "stage add of a present key");
  probe = key_a;
  probe.dport = 81;
  acl_stage_del(.tuple(0), .key(probe), .mask(mask_v4));
  seq = last_seq();
  expect_status(seq, ST_NOT_FOUND, "stage delete of an absent key");
  acl_stage(.tuple(0), .key(key_c), .mask(mask_any), .prio(7), .rule(16'h0077), .action(7));
  seq = last_seq();
  expect_status(seq, ST_INVALID, "stage add with another mask");
  acl_stage_del(.tuple(0), .key(key_a), .mask(mask_any));
  seq = last_seq();
  expect_status(seq, ST_INVALID, "stage delete with another mask");
  acl_stage_del(.tuple(5), .key(key_a), .mask(mask_any));
  seq = last_seq();
  expect_status(seq, ST_NOT_FOUND, "stage delete in an empty tuple");

  // Replace a rule across a commit, naming it by keys that differ only in bits the mask drops
  probe = key_a;
  probe.src[127:32] = {3{32'hDEAD_BEEF}};
  probe.src[7:0] = ~probe.src[7:0];
  probe.dst[15:0] = ~probe.dst[15:0];
  probe.sport = ~probe.sport;
  probe.dscp = ~probe.dscp;
  acl_stage_del(.tuple(0), .key(probe), .mask(mask_v4));
  seq = last_seq();
  expect_status(seq, ST_OK, "stage delete by a key with other unmasked bits");
  probe.dst[127:32] = '1;
  acl_stage(.tuple(0), .key(probe), .mask(mask_v4), .prio(300), .rule(16'h001A), .action(5));
  wait_commands();
  expect_acl(key_a, 1, 16'h000A, 1);
  acl_commit();
  wait_commands();
  expect_acl(key_a, 1, 16'h001A, 5);

  // A tuple takes a new mask only once empty in both versions
  acl_stage(.tuple(4), .key(key_a), .mask(mask_any), .prio(1), .rule(16'h0040), .action(6));
  acl_commit();
  acl_stage_del(.tuple(4), .key(key_a), .mask(mask_any));
  acl_stage(.tuple(4), .key(key_a), .mask(mask_v4), .prio(1), .rule(16'h0041), .action(6));
  seq = last_seq();
  expect_status(seq, ST_INVALID, "new mask while the active version holds a rule");
  acl_commit();
  acl_stage(.tuple(4), .key(key_a), .mask(mask_v4), .prio(1000), .rule(16'h0042), .action(8));
  seq = last_seq();
  expect_status(seq, ST_OK, "new mask on an emptied tuple");
  acl_commit();
  wait_commands();
  expect_acl(key_a, 1, 16'h0042, 8);

  // Commits back to back with lookups running
  brl_tb.u_cmd.gap_max = 0;
  for (int i = 0; i < 24; i++) begin
    probe = random_v4_key();
    acl_stage(.tuple(5), .key(probe), .mask(mask_v4), .prio(16'($urandom())),
              .rule(16'(i + 16'h500)), .action(4'(i)));
    if (i % 3 == 0) acl_commit();
  end
  acl_commit();
  wait_commands();

  // Default action change
  reg_write(REG_CONTROL, 32'h2);
  probe = key_a;
  probe.dport = 9999;
  expect_acl(probe, 0, 0, 2);
  stream_stop = 1'b1;
endtask

// Fill to rated capacity, then past it into displacement, the stash and table full
static task automatic test_acl_fill();
  int tuples;
  int rule_index;
  acl_mask_t masks[16];
  acl_key_t keys[16][$];
  int full_seen;

  start();
  tuples = LARGE_BUILD ? 1 : 2;
  void'($value$plusargs("FILL_TUPLES=%d", tuples));
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 90;
  brl_tb.u_lookup.load_percent = 80;
  fork
    lookup_stream();
  join_none

  for (int t = 0; t < NUM_TUPLES; t++)
    masks[t] = make_mask(1'(t % 2), 32 - t, 24 + t % 9, 16 - t, 16, 1, t % 3 == 0);

  rule_index = 1;
  for (int t = 0; t < tuples; t++) begin
    for (int i = 0; i < RATED_RULES_PER_TUPLE; i++) begin
      acl_key_t key;
      key = random_v4_key();
      acl_stage(.tuple(t), .key(key), .mask(masks[t]), .prio(16'($urandom())),
                .rule(16'(rule_index)), .action(4'($urandom())));
      keys[t].push_back(key);
      rule_index++;
      if (i % 32 == 31) acl_commit();
      if (acl_probes.size() > 512) void'(acl_probes.pop_front());
    end
    acl_commit();
  end
  wait_commands();
  $display("acl_fill: %0d tuples at rated load by clock %0d", tuples, brl_tb.u_sb.cycle);
  if (brl_tb.u_sb.full_count != 0) fail("table full at or below rated capacity");
  check_acl_counts();

  // Past rated capacity on tuple 0 until table full
  brl_tb.u_sb.full_allowed = 1'b1;
  full_seen = 0;
  for (int i = 0; i < 4 * RATED_RULES_PER_TUPLE && full_seen < 8; i++) begin
    acl_key_t key;
    key = random_v4_key();
    acl_stage(.tuple(0), .key(key), .mask(masks[0]), .prio(16'($urandom())), .rule(16'(rule_index)),
              .action(4'($urandom())));
    keys[0].push_back(key);
    rule_index++;
    if (i % 8 == 7) begin
      acl_commit();
      wait_commands();
      full_seen = brl_tb.u_sb.full_count;
    end
  end
  acl_commit();
  wait_commands();
  $display("acl_fill: tuple 0 took %0d adds, %0d table full", keys[0].size(),
           brl_tb.u_sb.full_count);
  if (brl_tb.u_sb.full_count == 0) fail("tuple 0 never reached table full");

  // Every rule of tuple 0 still matches after the full answers
  stream_stop = 1'b1;
  drain();
  stream_stop = 1'b0;
  foreach (keys[0][i]) lookup_key(keys[0][i]);
  drain();

  // Commits right behind displacing adds
  fork
    lookup_stream();
  join_none
  for (int i = 0; i < 48; i++) begin
    acl_key_t key;
    key = random_v4_key();
    acl_stage(.tuple(0), .key(key), .mask(masks[0]), .prio(16'($urandom())), .rule(16'(rule_index)),
              .action(4'($urandom())));
    rule_index++;
    acl_commit();
  end
  wait_commands();

  // Delete and reinsert rules so stash slots are freed and reused
  for (int i = 0; i < 16; i++) acl_stage_del(.tuple(0), .key(keys[0][i]), .mask(masks[0]));
  acl_commit();
  acl_commit();
  for (int i = 0; i < 16; i++)
    acl_stage(.tuple(0), .key(keys[0][i]), .mask(masks[0]), .prio(16'(i)),
              .rule(16'(rule_index + i)), .action(4'(i)));
  acl_commit();
  acl_commit();
  wait_commands();
  stream_stop = 1'b1;
  drain();
  foreach (keys[0][i]) lookup_key(keys[0][i]);
  check_acl_counts();
endtask

static task automatic check_acl_counts();
  bit [31:0] status;
  int polls;
  wait_commands();

  // Counts settle once cleanup has ended. A sweep of every touched tuple can
  // take several thousand clocks, so the bound is generous.
  polls = 0;
  do begin
    reg_read(REG_STATUS, status);
    polls++;
  end while ((status[2] || status[4]) && polls < 50000);
  if (status[2] || status[4]) fail($sformatf("ACL engine still busy, STATUS 0x%08h", status));
  $display("ACL cleanup settled after %0d STATUS polls", polls);
  check_equal("STATUS active version", status[3], acl_active_version);
  reg_expect(REG_ACL_V0, acl_live_count(0), "ACL_V0");
  reg_expect(REG_ACL_V1, acl_live_count(1), "ACL_V1");
endtask

// ACL insert cost between 40% and 50% table load
static task automatic test_perf_acl();
  acl_mask_t mask;
  int tuples;
  longint clocks;
  int count;
  longint start_cycle;

  start();
  tuples = NUM_TUPLES;
  void'($value$plusargs("FILL_TUPLES=%d", tuples));
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 90;
  fork
    lookup_stream();
  join_none

  for (int t = 0; t < tuples; t++) begin
    mask = make_mask(1, 32, 32, 16, 16, 1, 0);
    for (int i = 0; i < RATED_RULES_PER_TUPLE * 4 / 5; i++)
    acl_stage(.tuple(t), .key(random_v4_key()), .mask(mask), .prio(16'($urandom())), .rule(16'(i)),
              .action(4'($urandom())));
    if (acl_probes.size() > 512) acl_probes = acl_probes[0:511];
  end
  acl_commit();
  wait_commands();

  clocks = brl_tb.u_sb.acl_add_clocks;
  count = brl_tb.u_sb.acl_add_count;
  start_cycle = brl_tb.u_sb.cycle;
  for (int t = 0; t < tuples; t++)
    for (int i = RATED_RULES_PER_TUPLE * 4 / 5; i < RATED_RULES_PER_TUPLE; i++)
      acl_stage(.tuple(t), .key(random_v4_key()), .mask(mask), .prio(16'($urandom())),
                .rule(16'(i)), .action(4'($urandom())));
  wait_commands();
  stream_stop = 1'b1;

  begin
    real latency;
    real interval;
    count = brl_tb.u_sb.acl_add_count - count;
    latency = real'(brl_tb.u_sb.acl_add_clocks - clocks) / count;
    interval = real'(brl_tb.u_sb.cycle - start_cycle) / count;
    $display(
        "perf_acl: %0d inserts from 40%% to 50%% load, mean latency %.1f clocks, mean interval %.1f clocks",
        count, latency, interval);
    if (interval > 200.0) fail($sformatf("ACL insert interval %.1f over 200 clocks", interval));
  end
endtask

// Lookup of one key against the model's active version, checked when its result returns
static task automatic expect_acl_model(input acl_key_t key);
  seen_result_t expected;
  expected = acl_expectation(key);
  expect_acl(key, expected.acl_hit, expected.rule, expected.action);
endtask

// Commits right behind stage writes that wait for the forced bubble
static task automatic test_acl_commit_behind_stage();
  int rounds;
  int rule_index;
  int checked;
  bit [31:0] bubbles_before;
  bit [31:0] bubbles_after;
  acl_key_t live_keys[4][$];
  acl_key_t changed[$];

  start();
  table_setup();
  rounds = 60;
  void'($value$plusargs("ROUNDS=%d", rounds));
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 100;
  reg_read(REG_BUBBLES, bubbles_before);
  fork
    lookup_stream();
  join_none

  rule_index = 1;
  checked = 0;
  for (int round = 0; round < rounds; round++) begin
    int seq;
    changed.delete();

    // Stage adds and deletes back to back, the commit right behind them
    repeat ($urandom_range(4, 1)) begin
      int tuple;
      acl_key_t key;
      tuple = $urandom_range(3);
      key = fresh_rule_key(tuple);
      acl_stage(.tuple(tuple), .key(key), .mask(tuple_mask_for(tuple)), .prio(16'($urandom())),
                .rule(16'(rule_index)), .action(4'($urandom())));
      rule_index++;
      live_keys[tuple].push_back(key);
      changed.push_back(key);
    end
    repeat ($urandom_range(2)) begin
      int tuple;
      int index;
      tuple = $urandom_range(3);
      if (live_keys[tuple].size() > 1) begin
        index = $urandom_range(live_keys[tuple].size() - 2);
        changed.push_back(live_keys[tuple][index]);
        acl_stage_del(.tuple(tuple), .key(live_keys[tuple][index]), .mask(tuple_mask_for(tuple)));
        live_keys[tuple].delete(index);
      end
    end
    acl_commit();
    seq = last_seq();
    if (acl_probes.size() > 64) acl_probes = acl_probes[acl_probes.size()-64:$];

    // Lookups requested after the completion must see the new version
    expect_status(seq, ST_OK, "acl_commit behind stage commands");
    foreach (changed[i]) begin
      expect_acl_model(changed[i]);
      checked++;
    end
  end

  stream_stop = 1'b1;
  drain();
  reg_read(REG_BUBBLES, bubbles_after);
  $display("acl_commit_behind_stage: %0d commits, %0d keys looked up right after a completion, %0d forced bubbles",
           rounds, checked, bubbles_after - bubbles_before);
  if (bubbles_after == bubbles_before) fail("no forced bubble, so no stage write waited for one");
  check_acl_counts();
endtask
