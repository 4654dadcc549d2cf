// Requests that meet on one entry, tuple mask, command packet or register

// Directed lookups checked against the model's current tables
static task automatic meet_expect_route(input acl_key_t key);
  seen_result_t expected;
  expected = route_expectation(key.vrf, key.fam, key.dst);
  expect_route(key.vrf, key.fam, key.dst, expected.route_hit, expected.nh, expected.len);
endtask

static task automatic meet_expect_status(input string what, input bit [3:0] status);
  expect_status(last_seq(), status, what);
endtask

// Host routes aimed at two buckets of each way. Each round frees one slot far from the home
// pair of an absent route, so that its add must move routes to reach the slot. Right behind
// that add come a duplicate add of every route that shares a bucket with its home pair, some
// of which it is moving, then a delete and an add of one of them.
static task automatic test_meet_host_moved();
  bit [127:0] net;
  bit [127:0] hosts[$];
  int host_pair_index[$];
  bit [31:0] pairs[4];
  bit [11:0] vrf;
  int count;
  int rounds;
  int moved_ok;
  int overlapped;
  int duplicates;
  bit [3:0] status;

  race_setup();
  brl_tb.u_sb.full_allowed = 1'b1;
  rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));
  vrf = 12'd14;
  count = 4 * HOST_BUCKET_ENTRIES + 4;
  net = 128'h2001_0db8_00bb_0001 << 64;
  moved_ok = 0;
  overlapped = 0;
  duplicates = 0;

  host_aim_setup(vrf, net);
  pick_pairs(HOST_BUCKETS, pairs);
  for (int i = 0; i < count; i++) begin
    hosts.push_back(host_aimed(vrf, net, pairs[i%4]));
    host_pair_index.push_back(i % 4);
    race_keys.push_back(route_key_of(vrf, V6, hosts[i]));
  end
  race_keys.push_back(route_key_of(vrf, V6, net | 128'h4321));
  race_start();
  route_add(.vrf(vrf), .pfx(net), .len(64), .nh(20'hE0064), .fam(V6));

  for (int round = 0; round < rounds; round++) begin
    int far[$];
    int near[$];
    int in;
    int move_seq;
    bit full_home;
    bit [31:0] home;

    // Every slot of the four buckets taken
    for (int i = 0; i < count; i++) begin
      int held;
      held = 0;
      foreach (hosts[j]) held += route_present(route_key(vrf, V6, 128, hosts[j]));
      if (held >= 4 * HOST_BUCKET_ENTRIES) break;
      if (route_present(route_key(vrf, V6, 128, hosts[i]))) continue;
      route_add(.vrf(vrf), .pfx(hosts[i]), .len(128), .nh(20'hE1000 + 20'(i)), .fam(V6));
      last_status(status);
    end

    // An absent route, and the held routes that share a bucket with its home pair or not
    in = -1;
    for (int i = 0; i < count; i++)
    if (!route_present(route_key(vrf, V6, 128, hosts[i]))) in = i;
    if (in < 0) begin
      fail("meet_host_moved: every aimed route is held");
      break;
    end
    home = pairs[host_pair_index[in]];
    for (int i = 0; i < count; i++) begin
      bit [31:0] pair;
      if (!route_present(route_key(vrf, V6, 128, hosts[i]))) continue;
      pair = pairs[host_pair_index[i]];
      if (pair[15:0] == home[15:0] || pair[31:16] == home[31:16]) near.push_back(i);
      else far.push_back(i);
    end
    near.shuffle();
    if (far.size() == 0) begin
      fail("meet_host_moved: no route outside the home buckets to free a slot");
      break;
    end

    // A slot freed far away, the moving add, and commands on the routes it may move. With
    // every slot taken before the delete, both home buckets are full and the add must move.
    full_home = (near.size() + far.size() == 4 * HOST_BUCKET_ENTRIES);
    route_del(.vrf(vrf), .pfx(hosts[far[0]]), .len(128), .fam(V6));
    route_add(.vrf(vrf), .pfx(hosts[in]), .len(128), .nh(20'hE2000 + 20'(round)), .fam(V6));
    move_seq = last_seq();
    foreach (near[j]) begin
      route_add(.vrf(vrf), .pfx(hosts[near[j]]), .len(128), .nh(20'hEBAD0), .fam(V6));
      if (j == 0 && !brl_tb.u_sb.status_of_seq.exists(move_seq)) overlapped++;
      duplicates++;
    end
    route_del(.vrf(vrf), .pfx(hosts[near[0]]), .len(128), .fam(V6));
    route_add(.vrf(vrf), .pfx(hosts[near[0]]), .len(128), .nh(20'hE3000 + 20'(round)), .fam(V6));
    wait_commands();
    if (full_home && brl_tb.u_sb.status_of_seq[move_seq] == ST_OK) moved_ok++;
    $display("meet_host_moved: round %0d, add answered %0d with home buckets %0s, %0d routes share them",
             round, brl_tb.u_sb.status_of_seq[move_seq], full_home ? "full" : "not known full",
             near.size());
    foreach (hosts[i]) meet_expect_route(route_key_of(vrf, V6, hosts[i]));
  end

  // Everything out again
  foreach (hosts[i])
  if (route_present(route_key(vrf, V6, 128, hosts[i])))
    route_del(.vrf(vrf), .pfx(hosts[i]), .len(128), .fam(V6));
  route_del(.vrf(vrf), .pfx(net), .len(64), .fam(V6));
  wait_commands();
  race_end();
  check_route_counts();
  check_bank_words("meet_host_moved");
  $display("meet_host_moved: %0d of %0d adds into full home buckets answered ok, %0d duplicate adds, %0d met the add in flight",
           moved_ok, rounds, duplicates, overlapped);
  if (moved_ok == 0) fail("no add into full home buckets answered ok, so no route was moved");
  if (overlapped == 0) fail("no duplicate add was taken while the moving add ran");
  race_summary("meet_host_moved");
endtask

// Stage adds and deletes with another mask while the last rule of the tuple leaves it. The
// tuple keeps its mask while any rule is live in either version.
static task automatic test_meet_mask_change();
  acl_mask_t masks[3];
  acl_key_t keys[3];
  int tuple;
  int rounds;

  race_setup();
  table_setup();
  tuple = 4;
  rounds = 2;
  void'($value$plusargs("ROUNDS=%d", rounds));
  masks[0] = make_mask(1, 24, 24, 0, 16, 1, 0);
  masks[1] = make_mask(0, 16, 32, 16, 0, 0, 1);
  masks[2] = make_mask(1, 8, 8, 8, 8, 1, 1);
  keys[0] = make_key(7, V4, v4(10, 44, 1, 1), v4(10, 45, 2, 2), 1000, 80, 6, 10);
  keys[1] = make_key(7, V4, v4(10, 44, 1, 1), v4(10, 45, 2, 2), 1000, 443, 17, 10);
  keys[2] = make_key(200, V4, v4(10, 46, 3, 3), v4(10, 47, 4, 4), 2000, 53, 17, 0);
  foreach (keys[i]) race_keys.push_back(keys[i]);
  race_start();

  for (int round = 0; round < rounds; round++) begin
    bit [15:0] rule_base;
    rule_base = 16'h0A00 + 16'(round << 4);

    // One live rule, staged for delete. The active version still holds it.
    acl_stage(.tuple(tuple), .key(keys[0]), .mask(masks[0]), .prio(16'd300), .rule(rule_base),
              .action(4'h1));
    acl_commit();
    acl_stage_del(.tuple(tuple), .key(keys[0]), .mask(masks[0]));
    meet_expect_status("stage delete of the last rule", ST_OK);
    acl_stage(.tuple(tuple), .key(keys[1]), .mask(masks[1]), .prio(16'd301), .rule(rule_base + 1),
              .action(4'h2));
    meet_expect_status("stage add with a new mask before the delete is committed", ST_INVALID);
    acl_stage_del(.tuple(tuple), .key(keys[0]), .mask(masks[1]));
    meet_expect_status("stage delete with a new mask before the delete is committed",
                       ST_INVALID);

    // The commit, and the new mask right behind it while its cleanup runs
    acl_commit();
    acl_stage(.tuple(tuple), .key(keys[1]), .mask(masks[1]), .prio(16'd302), .rule(rule_base + 2),
              .action(4'h3));
    meet_expect_status("stage add with a new mask right behind the commit", ST_OK);
    acl_commit();
    wait_commands();
    meet_expect_status("commit of the rule with the new mask", ST_OK);
    expect_acl_model(keys[1]);
    expect_acl_model(keys[0]);

    // A rule that was only staged, deleted again, leaves the tuple free
    acl_stage_del(.tuple(tuple), .key(keys[1]), .mask(masks[1]));
    acl_commit();
    acl_stage(.tuple(tuple), .key(keys[2]), .mask(masks[2]), .prio(16'd303), .rule(rule_base + 3),
              .action(4'h4));
    meet_expect_status("stage add into an empty tuple", ST_OK);
    acl_stage_del(.tuple(tuple), .key(keys[2]), .mask(masks[2]));
    meet_expect_status("stage delete of a rule that was only staged", ST_OK);
    acl_stage(.tuple(tuple), .key(keys[0]), .mask(masks[0]), .prio(16'd304), .rule(rule_base + 4),
              .action(4'h5));
    meet_expect_status("stage add with the first mask once the staged rule is gone", ST_OK);
    acl_commit();
    wait_commands();
    expect_acl_model(keys[0]);
    expect_acl_model(keys[2]);

    // Empty again for the next round
    acl_stage_del(.tuple(tuple), .key(keys[0]), .mask(masks[0]));
    acl_commit();
    wait_commands();
  end
  race_end();
  check_acl_counts();
  race_summary("meet_mask_change");
endtask

// Malformed ACL packets while rules are staged. They complete as invalid in their place and
// leave the active version, the staged rules and STATUS bit 3 as they were.
static task automatic test_meet_bad_commit();
  acl_mask_t mask;
  acl_key_t keys[3];
  bit [127:0] beats[$];
  bit [127:0] beat0;
  bit [31:0] status;
  bit version;
  int tuple;
  int bad_seq;

  race_setup();
  table_setup();
  tuple = 1;
  mask = tuple_mask_for(tuple);
  foreach (keys[i]) begin
    keys[i] = fresh_rule_key(tuple);
    race_keys.push_back(keys[i]);
  end
  race_start();

  acl_stage(.tuple(tuple), .key(keys[0]), .mask(mask), .prio(16'd500), .rule(16'h0B00),
            .action(4'h5));
  acl_commit();
  wait_commands();
  reg_read(REG_STATUS, status);
  version = status[3];

  // The live rule staged for delete, another staged for add
  acl_stage_del(.tuple(tuple), .key(keys[0]), .mask(mask));
  acl_stage(.tuple(tuple), .key(keys[1]), .mask(mask), .prio(16'd501), .rule(16'h0B01),
            .action(4'h6));

  // Commit one beat long, then a stage add one beat short, back to back
  beat0 = '0;
  beat0[7:0] = OP_ACL_COMMIT;
  beat0[23:8] = 16'hB0C0;
  beats = {beat0};
  beats.push_back({4{$urandom()}});
  send_raw(beats);
  bad_seq = last_seq();
  build_acl(beats, OP_ACL_ADD, 16'hB0C1, 4'(tuple), keys[2], mask, 16'd502, 16'h0B02, 4'h7);
  void'(beats.pop_back());
  send_raw(beats);
  expect_status(bad_seq, ST_INVALID, "commit with two beats");
  meet_expect_status("stage add with three beats", ST_INVALID);
  wait_commands();
  reg_read(REG_STATUS, status);
  check_equal("STATUS version after a malformed commit", status[3], version);
  foreach (keys[i]) expect_acl_model(keys[i]);

  // The good commit activates what was staged, and nothing of the malformed add
  acl_commit();
  wait_commands();
  reg_read(REG_STATUS, status);
  check_equal("STATUS version after the good commit", status[3], !version);
  foreach (keys[i]) expect_acl_model(keys[i]);
  acl_stage(.tuple(tuple), .key(keys[2]), .mask(mask), .prio(16'd503), .rule(16'h0B03),
            .action(4'h8));
  meet_expect_status("stage add of the key the malformed add carried", ST_OK);
  acl_commit();
  wait_commands();
  foreach (keys[i]) expect_acl_model(keys[i]);
  race_end();
  reg_expect(REG_MALFORMED, malformed_count, "MALFORMED");
  check_acl_counts();
  race_summary("meet_bad_commit");
endtask

// Reads of LOOKUPS, CPL_NOTFOUND and LAST_ERROR swept across a counter clear. A read whose
// address is accepted in the clear's clock or later returns the cleared counts, an earlier one
// the counts before it, and LAST_ERROR is never cleared.
static task automatic test_meet_read_clear();
  bit [11:0] addrs[3];
  int offsets[$];
  bit seen_before;
  bit seen_same;
  bit seen_after;
  string line;

  start();
  port_watch_start();
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 100;
  addrs = '{REG_LOOKUPS, REG_CPL_NOTFOUND, REG_LAST_ERROR};
  seen_before = 1'b0;
  seen_same = 1'b0;
  seen_after = 1'b0;
  for (int trial = 0; trial < 24; trial++) begin
    bit [11:0] addr;
    bit [31:0] old_value;
    bit [31:0] data;
    bit [31:0] expected;
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    longint accept_clock;
    longint write_valid;
    longint address_clock;
    longint read_valid;
    longint clear_clock;
    int lead;
    int lag;

    // Something to clear, then nothing moving
    lookup(.vrf(12'(trial)), .fam(V4), .dst(random_addr()));
    route_del(.vrf(12'(trial)), .pfx(v4(10, 99, 8'(trial), 0)), .len(24));
    wait_commands();
    drain();
    addr = addrs[trial%3];
    read_quiet(addr, old_value);
    if (addr != REG_LAST_ERROR && old_value == 0)
      fail($sformatf("0x%03h is 0 before the clear", addr));

    // Write lead clocks in, read lag clocks in
    lead = (trial < 8) ? 8 - trial : 0;
    lag  = (trial < 8) ? 0 : trial - 8;
    fork
      begin
        repeat (lead) @(posedge brl_tb.clk);
        timed_write(REG_CONTROL, 32'h0000_0100, 4'h2, 0, 0, 0, write_resp, accept_clock,
                    write_valid);
      end
      begin
        repeat (lag) @(posedge brl_tb.clk);
        timed_read(addr, 0, data, read_resp, address_clock, read_valid);
      end
    join
    check_equal("CONTROL clear response", write_resp, 2'b00);
    check_equal("read response beside a clear", read_resp, 2'b00);
    control_written(32'h0000_0100, 4'h2);
    clear_clock = accept_clock + 1;
    offsets.push_back(int'(address_clock - clear_clock));
    if (address_clock < clear_clock) seen_before = 1'b1;
    if (address_clock == clear_clock) seen_same = 1'b1;
    if (address_clock > clear_clock) seen_after = 1'b1;

    if (addr == REG_LAST_ERROR) expected = {4'b0, last_error};
    else expected = (address_clock >= clear_clock) ? 0 : old_value;
    if (data != expected)
      fail($sformatf(
           "read of 0x%03h with its address %0d clocks from the clear clock gave %0d, expected %0d",
           addr,
           address_clock - clear_clock,
           data,
           expected
           ));
  end
  if (!seen_before || !seen_same || !seen_after)
    fail($sformatf("sweep missed a side of the clear: before %0d, same clock %0d, after %0d",
                   seen_before, seen_same, seen_after));
  line = "";
  foreach (offsets[i]) line = {line, $sformatf(" %0d", offsets[i])};
  $display("meet_read_clear: read address clocks from the clear clock:%s", line);
  port_watch = 1'b0;
endtask

// Deletes back to back in three VRFs of one shape, each shrinking an array of the same size in
// one bank: a result array of four slots and a level-4 child array of four words
static task automatic test_meet_delete_reserve();
  bit [11:0] vrfs[3];
  int rounds;

  race_setup();
  rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));
  vrfs = '{12'd50, 12'd51, 12'(NUM_VRF - 3)};
  foreach (vrfs[v]) begin
    race_keys.push_back(route_key_of(vrfs[v], V4, v4(10, 50, 8, 9)));
    race_keys.push_back(route_key_of(vrfs[v], V4, v4(10, 50, 9, 9)));
    race_keys.push_back(route_key_of(vrfs[v], V4, v4(10, 50, 14, 9)));
    race_keys.push_back(route_key_of(vrfs[v], V4, v4(10, 50, 8'h38, 9)));
  end
  race_keys.shuffle();

  // A /16, a level-5 node holding /21 to /24, and /24s in four level-5 nodes under one level-4
  // node
  foreach (vrfs[v]) begin
    route_add(.vrf(vrfs[v]), .pfx(v4(10, 50, 0, 0)), .len(16), .nh(20'h50016 + 20'(v << 8)));
    for (int len = 21; len <= 24; len++)
    route_add(.vrf(vrfs[v]), .pfx(v4(10, 50, 8, 0)), .len(len),
              .nh(20'h50000 + 20'(v << 8) + 20'(len)));
    for (int n = 1; n < 4; n++)
    route_add(.vrf(vrfs[v]), .pfx(v4(10, 50, 8'(n << 4 | 8), 0)), .len(24),
              .nh(20'h51000 + 20'(v << 8) + 20'(n)));
  end
  wait_commands();
  race_start();

  for (int round = 0; round < rounds; round++) begin
    int first_seq;
    brl_tb.u_lookup.res_ready_percent = (round % 2 == 1) ? 60 : 100;

    // Result arrays of four slots shrink to three, back to back
    first_seq = last_seq() + 1;
    foreach (vrfs[v]) route_del(.vrf(vrfs[v]), .pfx(v4(10, 50, 8, 0)), .len(22));

    // Child arrays of four words shrink to three, back to back
    foreach (vrfs[v]) route_del(.vrf(vrfs[v]), .pfx(v4(10, 50, 8'h38, 0)), .len(24));
    wait_commands();
    for (int seq = first_seq; seq <= last_seq(); seq++)
    check_equal($sformatf("round %0d delete %0d status", round, seq - first_seq),
                brl_tb.u_sb.status_of_seq[seq], ST_OK);
    foreach (race_keys[i]) meet_expect_route(race_keys[i]);

    // Back as they were
    foreach (vrfs[v]) begin
      route_add(.vrf(vrfs[v]), .pfx(v4(10, 50, 8, 0)), .len(22), .nh(20'h52000 + 20'(round)));
      route_add(.vrf(vrfs[v]), .pfx(v4(10, 50, 8'h38, 0)), .len(24),
                .nh(20'h53000 + 20'(round)));
    end
    wait_commands();
  end
  race_end();
  check_route_counts();
  check_bank_words("meet_delete_reserve");
  race_summary("meet_delete_reserve");
endtask

// A stage add queued right behind a commit whose cleanup runs long. STATUS is read back to back,
// and no read that shows cleanup running may have its address accepted in or after the clock
// of the add's completion.
static longint meet_accept_clock;
static longint meet_cpl_clock;
static bit meet_watch;

static task automatic meet_seq_monitor(input int seq);
  meet_accept_clock = -1;
  meet_cpl_clock = -1;
  while (meet_watch) begin
    @(posedge brl_tb.clk);
    #(PORT_SKEW);
    if (meet_accept_clock < 0 && brl_tb.u_sb.accepted_seq >= seq) meet_accept_clock = port_clock;
    if (meet_cpl_clock < 0 && brl_tb.u_sb.status_of_seq.exists(seq)) meet_cpl_clock = port_clock;
  end
endtask

static task automatic test_meet_cleanup_wait();
  acl_key_t rules[$];
  int rule_tuple[$];
  int rounds;

  race_setup();
  table_setup();
  port_watch_start();
  port_keep_counts = 1'b0;
  rounds = 2;
  void'($value$plusargs("ROUNDS=%d", rounds));
  for (int i = 0; i < 64; i++) begin
    rule_tuple.push_back(i % 4);
    rules.push_back(fresh_rule_key(i % 4));
    if (i % 4 == 0) race_keys.push_back(rules[i]);
  end
  race_start();

  for (int round = 0; round < rounds; round++) begin
    acl_key_t key;
    int add_seq;
    int busy_reads;
    int busy_after_accept;
    longint last_busy;

    // A batch over four tuples, adds in the first round and deletes in the second
    foreach (rules[i]) begin
      if (round % 2 == 0)
        acl_stage(.tuple(rule_tuple[i]), .key(rules[i]), .mask(tuple_mask_for(rule_tuple[i])),
                  .prio(16'($urandom())), .rule(16'h0C00 + 16'(i)), .action(4'($urandom())));
      else
        acl_stage_del(.tuple(rule_tuple[i]), .key(rules[i]), .mask(tuple_mask_for(rule_tuple[i])));
    end
    wait_commands();

    // The commit and a stage add right behind it
    key = fresh_rule_key(5);
    race_keys.push_back(key);
    add_seq = brl_tb.u_sb.accepted_seq + 2;
    post_command(acl_request(OP_ACL_COMMIT, 0, key, '0, 0, 0, 0));
    post_command(acl_request(OP_ACL_ADD, 5, key, tuple_mask_for(5), 16'(round), 16'h0CF0 +
                             16'(round), 4'h3));
    meet_watch = 1'b1;
    fork
      meet_seq_monitor(add_seq);
    join_none

    // STATUS back to back until the add has completed and cleanup reads as ended
    busy_reads = 0;
    busy_after_accept = 0;
    last_busy = -1;
    for (int polls = 0; polls < 20000; polls++) begin
      bit [31:0] data;
      bit [1:0] resp;
      longint address_clock;
      longint valid_clock;
      timed_read(REG_STATUS, 0, data, resp, address_clock, valid_clock);
      if (data[4]) begin
        busy_reads++;
        last_busy = address_clock;
        if (meet_accept_clock >= 0 && address_clock > meet_accept_clock) busy_after_accept++;
      end else if (meet_cpl_clock >= 0) begin
        break;
      end
    end
    wait_commands();
    meet_watch = 1'b0;
    idle(2);
    $display("meet_cleanup_wait: round %0d, add taken in clock %0d and completed in %0d, cleanup read last in %0d",
             round, meet_accept_clock, meet_cpl_clock, last_busy);
    if (busy_after_accept == 0)
      fail($sformatf("round %0d: no STATUS read showed cleanup after the add was taken", round));
    if (meet_cpl_clock < 0) fail($sformatf("round %0d: the add never completed", round));
    else if (last_busy >= meet_cpl_clock)
      fail($sformatf("round %0d: STATUS showed cleanup %0d clocks after the add completed", round,
                     last_busy - meet_cpl_clock));
    expect_status(add_seq, ST_OK, "stage add behind a commit");
    acl_commit();
    wait_commands();
    expect_acl_model(key);
    acl_stage_del(.tuple(5), .key(key), .mask(tuple_mask_for(5)));
    acl_commit();
    wait_commands();
  end
  race_end();
  port_watch = 1'b0;
  check_acl_counts();
  race_summary("meet_cleanup_wait");
endtask
