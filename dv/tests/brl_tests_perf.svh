// Long tests of update cost, capacity and allocator fragmentation

// Default table sizes, shared with level_profile
localparam int MIX_PREFIXES = 100_000;
localparam int MIX_STREAM_CMDS = 1000;
localparam int MIX_SINGLE_CMDS = 200;
localparam int RATED_V4_PREFIXES = 262144;
localparam int RATED_V6_48 = 65536;
localparam int ROTATED_NODES = 1024;

// Table generators
static function automatic void table_setup();
  table_vrfs = '{0, 1, 2, 7, 100, 200, NUM_VRF / 2 + 3, NUM_VRF - 1};
  foreach (v4_blocks[v, b]) begin
    v4_blocks[v][b] = {96'b0, 8'($urandom_range(223, 1)), 4'($urandom()), 20'b0};
    v6_blocks[v][b] = {3'b001, 29'($urandom()), 96'b0};
  end
endfunction

static function automatic int mixed_len(bit fam);
  int pick;
  pick = $urandom_range(99);
  if (!fam) begin
    if (pick < 55) return 24;
    if (pick < 90) return $urandom_range(23, 16);
    return $urandom_range(32, 25);
  end
  if (pick < 55) return 48;
  return $urandom_range(64, 32);
endfunction

static function automatic bit [127:0] prefix_bits(bit fam, bit [127:0] addr, int len);
  return fam ? (addr & addr_mask(len)) : (addr & (addr_mask(len) >> 96));
endfunction

// IPv4 prefixes fall in 32 /12 blocks per VRF and IPv6 prefixes in 32 /32 blocks, so that
// upper nodes are shared the way they are in real tables.
static function automatic table_route_t fresh_route(bit fam);
  table_route_t route;
  route_key_t key;
  int v;
  do begin
    v = $urandom_range(7);
    route.vrf = table_vrfs[v];
    route.fam = fam;
    route.len = mixed_len(fam);
    if (fam) route.pfx = v6_blocks[v][$urandom_range(31)] | {32'b0, $urandom(), 64'b0};
    else route.pfx = v4_blocks[v][$urandom_range(31)] | {108'b0, 20'($urandom())};
    route.pfx = prefix_bits(fam, route.pfx, route.len);
    key = route_key(route.vrf, fam, route.len, route.pfx);
  end while (route_used.exists(
      key
  ));
  route_used[key] = 1'b1;
  route.nh = 20'($urandom());
  return route;
endfunction

// IPv6 /48 number index, alone in its level-11 node: 16 /32s of 4,096 /44s each, over four VRFs
static function automatic table_route_t lone_v6_48(int index);
  table_route_t route;
  route.vrf = table_vrfs[(index>>14)&3];
  route.fam = V6;
  route.len = 48;
  route.pfx = {16'h2001, 16'(16'h1000 + ((index >> 12) & 3)), 12'(index), 4'($urandom()), 80'b0};
  route.nh = 20'(index);
  route_used[route_key(route.vrf, V6, 48, route.pfx)] = 1'b1;
  return route;
endfunction

static function automatic bit tuple_is_v6(int tuple);
  return (tuple % 8 == 3) || (tuple % 8 == 5) || (tuple % 8 == 7);
endfunction

static function automatic acl_mask_t tuple_mask_for(int tuple);
  acl_mask_t mask;
  case (tuple % 8)
    0: mask = make_mask(1, 32, 32, 16, 16, 1, 0);
    1: mask = make_mask(0, 24, 24, 0, 16, 1, 0);
    2: mask = make_mask(1, 16, 32, 0, 16, 0, 0);
    3: mask = make_mask(0, 64, 64, 0, 16, 1, 0);
    4: mask = make_mask(1, 0, 24, 0, 16, 1, 1);
    5: mask = make_mask(0, 128, 128, 16, 16, 1, 0);
    6: mask = make_mask(1, 32, 0, 16, 0, 1, 0);
    default: mask = make_mask(0, 48, 48, 8, 8, 0, 1);
  endcase
  if (tuple >= 8) begin
    mask.vrf_exact = !mask.vrf_exact;
    if (mask.src_len > 4) mask.src_len -= 4;
    if (mask.dst_len > 4) mask.dst_len -= 4;
  end
  return mask;
endfunction

static function automatic acl_key_t fresh_rule_key(int tuple);
  acl_key_t key;
  acl_id_t id;
  bit fam;
  fam = tuple_is_v6(tuple);
  do begin
    key = make_key(
        table_vrfs[$urandom_range(
            7
        )],
        fam,
        fam ? random_addr() : {96'b0, $urandom()},
        fam ? random_addr() : {96'b0, $urandom()},
        16'($urandom()),
        16'($urandom()),
        ($urandom_range(
            1
        ) == 0) ? 8'd6 : 8'd17,
        6'($urandom())
    );
    id.tuple = 4'(tuple);
    id.masked_key = acl_masked(key, tuple_mask_for(tuple));
  end while (acl_used.exists(
      id
  ));
  acl_used[id] = 1'b1;
  return key;
endfunction

// Table commands
static task automatic table_add(input table_route_t route);
  route_add(.vrf(route.vrf), .pfx(route.pfx), .len(route.len), .nh(route.nh), .fam(route.fam));
endtask

static task automatic table_delete_random();
  int index;
  table_route_t route;
  index = $urandom_range(table_routes.size() - 1);
  route = table_routes[index];
  table_routes[index] = table_routes[table_routes.size()-1];
  void'(table_routes.pop_back());
  route_used.delete(route_key(route.vrf, route.fam, route.len, route.pfx));
  route_del(.vrf(route.vrf), .pfx(route.pfx), .len(route.len), .fam(route.fam));
endtask

static task automatic progress(input string what, input int done);
  if (done % 8192 == 0)
    $display(
        "%s: %0d issued, %0d completed, clock %0d, %0d table full",
        what,
        done,
        brl_tb.u_sb.completed_seq,
        brl_tb.u_sb.cycle,
        brl_tb.u_sb.full_count
    );
endtask

static task automatic start_long(input int default_period);
  start();
  thin_period = default_period;
  void'($value$plusargs("SAMPLE=%d", thin_period));
  brl_tb.u_sb.check_period = thin_period;
  capture_on = 1'b0;
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 90;
  brl_tb.u_lookup.res_ready_percent = 100;
  table_setup();
  $display("model check: 1 in %0d results while updates stream, every result in probe passes",
           thin_period);
endtask

static task automatic stream_on();
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none
endtask

static task automatic stream_off();
  stream_stop = 1'b1;
  drain();
endtask

// Probe pass over probe_keys
// The route or ACL fields of every result are compared with probe_expected, in order.
static task automatic run_probes(input string what, input bit check_route, input bit check_acl);
  int wrong;
  int idle;
  int load;
  drain();
  load = brl_tb.u_lookup.load_percent;
  brl_tb.u_sb.check_period = 1;
  captured.delete();
  capture_on = 1'b1;
  brl_tb.u_lookup.load_percent = 100;
  foreach (probe_keys[i]) lookup_key(probe_keys[i], i & 16'hFFFF);
  idle = 0;
  while (captured.size() < probe_keys.size() && idle < 2000) begin
    @(posedge brl_tb.clk);
    idle++;
  end
  capture_on = 1'b0;
  brl_tb.u_lookup.load_percent = load;
  drain();
  brl_tb.u_sb.check_period = thin_period;

  wrong   = 0;
  if (captured.size() != probe_keys.size())
    fail($sformatf("%s: %0d results for %0d lookups", what, captured.size(), probe_keys.size()));
  foreach (captured[i]) begin
    bit bad;
    seen_result_t seen;
    seen_result_t expected;
    if (i >= probe_expected.size()) break;
    seen = captured[i];
    expected = probe_expected[i];
    bad = (seen.tag != 16'(i));
    if (check_route)
      bad |= {seen.route_hit, seen.nh, seen.len} != {expected.route_hit, expected.nh, expected.len};
    if (check_acl)
      bad |= {seen.acl_hit, seen.rule, seen.action} !=
          {expected.acl_hit, expected.rule, expected.action};
    if (bad) begin
      wrong++;
      if (wrong <= 8)
        fail($sformatf(
             "%s %0d: vrf %0d fam %0d dst %032h gave tag 0x%04h route %0d/0x%05h/%0d acl %0d/0x%04h/%0d, expected route %0d/0x%05h/%0d acl %0d/0x%04h/%0d",
             what,
             i,
             probe_keys[i].vrf,
             probe_keys[i].fam,
             probe_keys[i].dst,
             seen.tag,
             seen.route_hit,
             seen.nh,
             seen.len,
             seen.acl_hit,
             seen.rule,
             seen.action,
             expected.route_hit,
             expected.nh,
             expected.len,
             expected.acl_hit,
             expected.rule,
             expected.action
             ));
    end
  end
  if (wrong > 8) fail($sformatf("%s: %0d wrong results in all", what, wrong));
  $display("%s: %0d lookups, %0d wrong", what, probe_keys.size(), wrong);
endtask

static function automatic seen_result_t route_expectation(bit [11:0] vrf, bit fam, bit [127:0] dst);
  seen_result_t  expected;
  route_answer_t answer;
  answer = route_answer(vrf, fam, dst, brl_tb.u_sb.completed_seq);
  expected = '0;
  expected.route_hit = answer.route_hit;
  expected.nh = answer.nh;
  expected.len = answer.len;
  return expected;
endfunction

static function automatic seen_result_t acl_expectation(acl_key_t key);
  seen_result_t expected;
  acl_answer_t  answer;
  answer = acl_answer(acl_active_set, key, brl_tb.u_sb.default_action);
  expected = '0;
  expected.acl_hit = answer.acl_hit;
  expected.rule = answer.rule;
  expected.action = answer.action;
  return expected;
endfunction

static function automatic acl_key_t route_probe_key(table_route_t route);
  acl_key_t key;
  key = '0;
  key.vrf = route.vrf;
  key.fam = route.fam;
  key.dst = inside_prefix(route.fam, route.pfx, route.len);
  return key;
endfunction

// Every route of table_routes against the model
static function automatic void probe_table_routes();
  probe_keys.delete();
  probe_expected.delete();
  foreach (table_routes[i]) begin
    acl_key_t key;
    key = route_probe_key(table_routes[i]);
    probe_keys.push_back(key);
    probe_expected.push_back(route_expectation(key.vrf, key.fam, key.dst));
  end
endfunction

static task automatic print_free_words(input string what);
  string free_line;
  string class_line;
  string model_line;
  bit [31:0] data;
  free_line  = "";
  class_line = "";
  model_line = "";
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    reg_read(REG_FREE_WORDS + 12'(4 * bank), data);
    free_line = {free_line, $sformatf(" %0d", data)};
    reg_read(REG_LARGEST_CLASS + 12'(4 * bank), data);
    class_line = {class_line, $sformatf(" %0d", data)};
    model_line = {model_line, $sformatf(" %0d", bank_used[bank])};
  end
  $display("%s: free words L0..L15 and result slots:%s", what, free_line);
  $display("%s: largest free class L0..L15 and result bank:%s", what, class_line);
  $display("%s: model's live words L0..L15 and result slots:%s", what, model_line);
endtask

static task automatic check_route_counts();
  reg_expect(REG_ROUTES_V4, route_count_v4, "ROUTES_V4");
  reg_expect(REG_ROUTES_V6, route_count_v6, "ROUTES_V6");
  reg_expect(REG_HOST_ROUTES, host_count, "HOST_ROUTES");
endtask

// Route command cost on a loaded table
static task automatic test_perf_route_mix();
  int prefixes;
  int stream_count;
  int single_count;
  int v6_count;
  longint load_start;
  longint load_clocks;
  longint stream_start;
  longint clocks;
  int count;
  real interval;
  real latency;
  longint add_clocks;
  int add_count;
  longint del_clocks;
  int del_count;
  real add_latency;
  real del_latency;

  prefixes = MIX_PREFIXES;
  stream_count = MIX_STREAM_CMDS;
  single_count = MIX_SINGLE_CMDS;
  void'($value$plusargs("PREFIXES=%d", prefixes));
  void'($value$plusargs("STREAM_CMDS=%d", stream_count));
  void'($value$plusargs("SINGLE_CMDS=%d", single_count));
  start_long(64);
  stream_on();

  // Load at full command rate
  v6_count   = 0;
  load_start = brl_tb.u_sb.cycle;
  for (int i = 1; i <= prefixes; i++) begin
    table_route_t route;
    route = fresh_route($urandom_range(4) == 0);
    v6_count += route.fam;
    table_add(route);
    table_routes.push_back(route);
    progress("perf_route_mix load", i);
  end
  wait_commands();
  load_clocks = brl_tb.u_sb.cycle - load_start;
  $display(
      "perf_route_mix: loaded %0d prefixes (%0d IPv4, %0d IPv6) in %0d clocks, %.1f clocks each",
      prefixes, prefixes - v6_count, v6_count, load_clocks, real'(load_clocks) / prefixes);
  if (brl_tb.u_sb.full_count != 0) fail("table full while loading the 100K-prefix table");
  check_route_counts();
  print_free_words("perf_route_mix after load");

  // Every route once
  stream_off();
  probe_table_routes();
  run_probes("perf_route_mix probes", 1'b1, 1'b0);
  stream_on();

  // Back-to-back adds and deletes
  stream_start = brl_tb.u_sb.cycle;
  for (int i = 0; i < stream_count; i++) begin
    if ($urandom_range(1) == 0) begin
      table_route_t route;
      route = fresh_route($urandom_range(4) == 0);
      table_add(route);
      table_routes.push_back(route);
    end else begin
      table_delete_random();
    end
  end
  wait_commands();
  interval = real'(brl_tb.u_sb.cycle - stream_start) / stream_count;

  // One command at a time
  clocks = brl_tb.u_sb.route_cmd_clocks;
  count = brl_tb.u_sb.route_cmd_count;
  add_clocks = brl_tb.u_sb.route_add_clocks;
  add_count = brl_tb.u_sb.route_add_count;
  del_clocks = brl_tb.u_sb.route_del_clocks;
  del_count = brl_tb.u_sb.route_del_count;
  for (int i = 0; i < single_count; i++) begin
    if ($urandom_range(1) == 0) begin
      table_route_t route;
      route = fresh_route($urandom_range(4) == 0);
      table_add(route);
      table_routes.push_back(route);
    end else begin
      table_delete_random();
    end
    wait_commands();
  end
  latency = real'(brl_tb.u_sb.route_cmd_clocks - clocks) / (brl_tb.u_sb.route_cmd_count - count);
  add_latency = real'(brl_tb.u_sb.route_add_clocks - add_clocks) /
      (brl_tb.u_sb.route_add_count - add_count);
  del_latency = real'(brl_tb.u_sb.route_del_clocks - del_clocks) /
      (brl_tb.u_sb.route_del_count - del_count);
  stream_off();

  $display("perf_route_mix: %0d back-to-back commands, mean completion interval %.1f clocks",
           stream_count, interval);
  $display("perf_route_mix: %0d single commands, mean latency %.1f clocks", single_count, latency);
  $display("perf_route_mix: mean clocks per route add %.1f (%0d), per route delete %.1f (%0d)",
           add_latency, brl_tb.u_sb.route_add_count - add_count, del_latency,
           brl_tb.u_sb.route_del_count - del_count);
  $display("perf_route_mix: %0d results, %0d compared with the model", brl_tb.u_sb.results_seen,
           brl_tb.u_sb.results_checked);
  check_route_counts();
  if (interval > 400.0)
    fail($sformatf("mean completion interval %.1f clocks, target 400", interval));
  if (latency > 400.0)
    fail($sformatf("mean route command latency %.1f clocks, target 400", latency));
  if (add_latency > 400.0) fail($sformatf("mean route add %.1f clocks, target 400", add_latency));
  if (del_latency > 400.0)
    fail($sformatf("mean route delete %.1f clocks, target 400", del_latency));
endtask

// One stage add of a fresh rule, round robin over the tuples
static task automatic stage_next_rule(inout int rule_index);
  int tuple;
  tuple = (rule_index - 1) % NUM_TUPLES;
  acl_stage(.tuple(tuple), .key(fresh_rule_key(tuple)), .mask(tuple_mask_for(tuple)),
            .prio(16'($urandom())), .rule(16'(rule_index)), .action(4'($urandom())));
  rule_index++;
  if (acl_probes.size() > 512) void'(acl_probes.pop_front());
endtask

// Cleanup time after a commit, seen as the wait of the next ACL command
static task automatic measure_cleanup(input int batch, inout int rule_index);
  longint commit_done;
  int seq;
  for (int i = 0; i < batch; i++) stage_next_rule(rule_index);
  acl_commit();
  wait_commands();
  commit_done = brl_tb.u_sb.completed_cycle;
  stage_next_rule(rule_index);
  seq = last_seq();
  while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
  $display(
      "perf_acl_load: after a batch of %0d stage adds, commit completion to next ACL command accepted %0d clocks, completed %0d clocks",
      batch, brl_tb.u_sb.accepted_cycle - commit_done, brl_tb.u_sb.completed_cycle - commit_done);
endtask

// ACL insert latency between 45% and 50% table load
static task automatic test_perf_acl_load();
  int slots;
  int fill;
  int rule_index;
  int batches[3];
  longint fill_start;
  longint clocks;
  int count;
  real latency;

  start_long(64);
  slots = 2 * RATED_RULES_PER_TUPLE * NUM_TUPLES;
  fill  = (slots * 45 + 99) / 100;
  stream_on();

  // Cleanup after batches of three sizes
  rule_index = 1;
  batches = '{16, 200, 1000};
  foreach (batches[i]) measure_cleanup(batches[i], rule_index);

  // Round-robin fill to 45%, streamed
  fill_start = brl_tb.u_sb.cycle;
  while (rule_index <= fill) begin
    stage_next_rule(rule_index);
    if (rule_index % 1024 == 0) acl_commit();
    progress("perf_acl_load fill", rule_index - 1);
  end
  acl_commit();
  wait_commands();
  $display("perf_acl_load: %0d rules in %0d tuples, %0d clocks since the cleanup batches",
           rule_index - 1, NUM_TUPLES, brl_tb.u_sb.cycle - fill_start);

  // Inserts up to 50%, one at a time
  clocks = brl_tb.u_sb.acl_add_clocks;
  count  = brl_tb.u_sb.acl_add_count;
  while (rule_index <= slots / 2) begin
    stage_next_rule(rule_index);
    wait_commands();
  end
  count   = brl_tb.u_sb.acl_add_count - count;
  latency = real'(brl_tb.u_sb.acl_add_clocks - clocks) / count;
  acl_commit();
  wait_commands();
  stream_off();
  $display("perf_acl_load: %0d inserts from %0d%% to 50%% load, mean latency %.1f clocks", count,
           fill * 100 / slots, latency);
  if (brl_tb.u_sb.full_count != 0) fail("table full at or below 50% load");
  check_acl_counts();
  if (latency > 200.0) fail($sformatf("mean ACL insert latency %.1f clocks, target 200", latency));
endtask

// IPv6 host routes at rated capacity
static task automatic test_cap_host();
  int target;
  int v;
  longint load_start;

  target = RATED_HOST_ROUTES;
  void'($value$plusargs("HOSTS=%d", target));
  start_long(64);
  stream_on();

  load_start = brl_tb.u_sb.cycle;
  for (int i = 1; i <= target; i++) begin
    table_route_t route;
    route_key_t   key;
    do begin
      v = $urandom_range(7);
      route.vrf = table_vrfs[v];
      route.fam = V6;
      route.len = 128;
      route.pfx = random_addr();
      key = route_key(route.vrf, V6, 128, route.pfx);
    end while (route_used.exists(
        key
    ));
    route_used[key] = 1'b1;
    route.nh = 20'(i);
    table_add(route);
    table_routes.push_back(route);
    progress("cap_host load", i);
  end
  wait_commands();
  $display("cap_host: %0d host routes added in %0d clocks, %0d table full", target,
           brl_tb.u_sb.cycle - load_start, brl_tb.u_sb.full_count);
  stream_off();
  check_route_counts();

  // Every host route by exact lookup, against the list added
  probe_keys.delete();
  probe_expected.delete();
  foreach (table_routes[i]) begin
    acl_key_t key;
    seen_result_t expected;
    key = '0;
    key.vrf = table_routes[i].vrf;
    key.fam = V6;
    key.dst = table_routes[i].pfx;
    expected = '0;
    expected.route_hit = 1'b1;
    expected.nh = table_routes[i].nh;
    expected.len = 8'd128;
    probe_keys.push_back(key);
    probe_expected.push_back(expected);
  end
  run_probes("cap_host probes", 1'b1, 1'b0);
endtask

// ACL rules at rated capacity over every tuple
static task automatic test_cap_acl();
  int rule_index;
  int own;
  acl_key_t keys[$];
  bit [15:0] rules[$];

  start_long(64);
  stream_on();

  rule_index = 1;
  for (int i = 0; i < RATED_RULES_PER_TUPLE; i++) begin
    for (int t = 0; t < NUM_TUPLES; t++) begin
      acl_key_t key;
      key = fresh_rule_key(t);
      acl_stage(.tuple(t), .key(key), .mask(tuple_mask_for(t)), .prio(16'($urandom())),
                .rule(16'(rule_index)), .action(4'($urandom())));
      keys.push_back(key);
      rules.push_back(16'(rule_index));
      rule_index++;
      if (acl_probes.size() > 512) void'(acl_probes.pop_front());
    end
    if (i % 64 == 63) acl_commit();
    progress("cap_acl load", rule_index - 1);
  end
  acl_commit();
  wait_commands();
  stream_off();
  $display("cap_acl: %0d rules staged and committed, %0d table full", rule_index - 1,
           brl_tb.u_sb.full_count);
  check_acl_counts();

  // Every rule by a lookup of its own key
  probe_keys.delete();
  probe_expected.delete();
  foreach (keys[i]) begin
    probe_keys.push_back(keys[i]);
    probe_expected.push_back(acl_expectation(keys[i]));
  end
  run_probes("cap_acl probes", 1'b0, 1'b1);
  own = 0;
  foreach (captured[i]) if (captured[i].acl_hit && captured[i].rule == rules[i]) own++;
  $display("cap_acl: %0d of %0d lookups returned their own rule, the rest a higher one", own,
           keys.size());
  foreach (captured[i]) begin
    if (!captured[i].acl_hit) begin
      fail($sformatf("cap_acl: rule 0x%04h missed by its own key", rules[i]));
      break;
    end
  end
endtask

// IPv6 /48s alone in their nodes, then IPv4 toward the rated 256K
static task automatic test_cap_v6_48();
  int v6_target;
  int v4_target;
  int v4_added;
  longint phase_start;
  table_route_t v6_routes[$];

  v6_target = RATED_V6_48;
  v4_target = RATED_V4_PREFIXES;
  void'($value$plusargs("V6_PREFIXES=%d", v6_target));
  void'($value$plusargs("V4_PREFIXES=%d", v4_target));
  start_long(64);
  brl_tb.u_sb.full_allowed = 1'b1;
  stream_on();

  // Lone /48s first
  phase_start = brl_tb.u_sb.cycle;
  for (int i = 0; i < v6_target && brl_tb.u_sb.full_count == 0; i++) begin
    table_route_t route;
    route = lone_v6_48(i);
    table_add(route);
    v6_routes.push_back(route);
    progress("cap_v6_48 /48 load", i + 1);
  end
  wait_commands();
  $display("cap_v6_48: %0d IPv6 /48s in %0d clocks, %0d table full", route_count_v6,
           brl_tb.u_sb.cycle - phase_start, brl_tb.u_sb.full_count);
  if (route_count_v6 < v6_target)
    fail($sformatf("table full after %0d of %0d IPv6 /48s", route_count_v6, v6_target));
  print_free_words("cap_v6_48 after /48s");

  // IPv4 with the realistic mix until the target or the first table full
  phase_start = brl_tb.u_sb.cycle;
  v4_added = 0;
  while (v4_added < v4_target && brl_tb.u_sb.full_count == 0) begin
    table_route_t route;
    route = fresh_route(V4);
    table_add(route);
    table_routes.push_back(route);
    v4_added++;
    progress("cap_v6_48 IPv4 load", v4_added);
  end
  wait_commands();
  $display("cap_v6_48: %0d IPv4 prefixes of %0d tried (target %0d, rated 262144) in %0d clocks",
           route_count_v4, v4_added, v4_target, brl_tb.u_sb.cycle - phase_start);
  if (brl_tb.u_sb.full_count != 0)
    fail($sformatf(
         "table full after %0d IPv4 prefixes next to %0d IPv6 /48s", route_count_v4, route_count_v6
         ));
  print_free_words("cap_v6_48 after IPv4");
  stream_off();
  check_route_counts();

  // Every /48 against its own next hop, every IPv4 prefix against the model
  probe_keys.delete();
  probe_expected.delete();
  foreach (v6_routes[i]) begin
    seen_result_t expected;
    expected = '0;
    expected.route_hit = 1'b1;
    expected.nh = v6_routes[i].nh;
    expected.len = 8'd48;
    probe_keys.push_back(route_probe_key(v6_routes[i]));
    probe_expected.push_back(expected);
  end
  run_probes("cap_v6_48 /48 probes", 1'b1, 1'b0);
  probe_table_routes();
  run_probes("cap_v6_48 IPv4 probes", 1'b1, 1'b0);
endtask

// One /24 added and deleted next to a sibling in the same level-5 node
static task automatic test_route_flap();
  int flaps;
  longint flap_start;

  flaps = 20000;
  void'($value$plusargs("FLAPS=%d", flaps));
  start_long(1);
  route_add(.vrf(1), .pfx(v4(10, 1, 0, 0)), .len(24), .nh(20'h01000));
  wait_commands();
  print_free_words("route_flap before");
  stream_on();

  flap_start = brl_tb.u_sb.cycle;
  for (int i = 1; i <= flaps; i++) begin
    route_add(.vrf(1), .pfx(v4(10, 1, 1, 0)), .len(24), .nh(20'(i)));
    route_del(.vrf(1), .pfx(v4(10, 1, 1, 0)), .len(24));
    progress("route_flap", 2 * i);
    if (i == 1000) begin
      wait_commands();
      repeat (200) @(posedge brl_tb.clk);
      print_free_words("route_flap after 1000 flaps");
    end
  end
  wait_commands();
  $display("route_flap: %0d add and delete pairs in %0d clocks, %.1f clocks per command", flaps,
           brl_tb.u_sb.cycle - flap_start, real'(brl_tb.u_sb.cycle - flap_start) / (2 * flaps));
  stream_off();
  repeat (200) @(posedge brl_tb.clk);
  print_free_words("route_flap after");
  if (brl_tb.u_sb.full_count != 0)
    fail($sformatf("%0d table full answers to the sibling add", brl_tb.u_sb.full_count));
  expect_route(1, V4, v4(10, 1, 0, 9), 1, 20'h01000, 24);
  expect_route(1, V4, v4(10, 1, 1, 9), 0, 0, 0);
  check_route_counts();
endtask

// Sixteen /24s in each of 1,024 level-5 nodes, added in rotation
static task automatic test_rotated_fill();
  int nodes;
  int seq_of[$];
  int first_full;
  int ok_before;
  longint fill_start;

  nodes = ROTATED_NODES;
  void'($value$plusargs("NODES=%d", nodes));
  start_long(1);
  brl_tb.u_sb.full_allowed = 1'b1;
  stream_on();

  fill_start = brl_tb.u_sb.cycle;
  for (int k = 0; k < 16; k++) begin
    for (int n = 0; n < nodes; n++) begin
      table_route_t route;
      route.vrf = 3;
      route.fam = V4;
      route.len = 24;
      route.pfx = v4(10, 8'(n >> 4), 8'(((n & 15) << 4) | k), 0);
      route.nh  = 20'((n << 4) | k);
      table_add(route);
      table_routes.push_back(route);
      seq_of.push_back(last_seq());
      progress("rotated_fill", k * nodes + n + 1);
    end
  end
  wait_commands();

  first_full = -1;
  ok_before  = 0;
  foreach (seq_of[i]) begin
    bit [3:0] status;
    status = brl_tb.u_sb.status_of_seq[seq_of[i]];
    if (status == ST_FULL && first_full < 0) first_full = i;
    if (status == ST_OK && first_full < 0) ok_before++;
  end
  $display("rotated_fill: %0d adds in %0d clocks, %0d table full, %0d routes in the table",
           seq_of.size(), brl_tb.u_sb.cycle - fill_start, brl_tb.u_sb.full_count, route_count_v4);
  if (first_full >= 0) begin
    $display(
        "rotated_fill: first table full at add %0d (/24 number %0d of node %0d), %0d routes held",
        first_full + 1, first_full / nodes, first_full % nodes, ok_before);
    fail($sformatf("table full at %0d routes, below %0d", ok_before, 16 * nodes));
  end
  stream_off();
  print_free_words("rotated_fill after");
  check_route_counts();
  probe_table_routes();
  run_probes("rotated_fill probes", 1'b1, 1'b0);
endtask

// Bank depths of the build, checked against the free counts of the empty table
static int bank_free_at_init[RESULT_BANK+1];

static task automatic read_bank_sizes();
  bit [31:0] data;
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    bank_free_at_init[bank] = (bank == RESULT_BANK) ? RESULT_SLOTS : NODE_BANK_WORDS[bank];
    reg_read(REG_FREE_WORDS + 12'(4 * bank), data);
    check_equal($sformatf("FREE_WORDS[%0d] of the empty table", bank), data,
                bank_free_at_init[bank]);
  end
endtask

// Words held per bank against the model's live arrays. Run it with no command in
// flight, and after the quarantine has drained.
static task automatic check_bank_words(input string what);
  string used_line;
  string model_line;
  bit [31:0] data;
  used_line  = "";
  model_line = "";
  wait_commands();
  repeat (2 * LOOKUP_LATENCY) @(posedge brl_tb.clk);
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    int held;
    reg_read(REG_FREE_WORDS + 12'(4 * bank), data);
    held = bank_free_at_init[bank] - int'(data);
    used_line = {used_line, $sformatf(" %0d", held)};
    model_line = {model_line, $sformatf(" %0d", bank_used[bank])};
    if (held != bank_used[bank])
      fail($sformatf("%s: bank %0d holds %0d words, the live arrays need %0d", what, bank, held,
                     bank_used[bank]));
  end
  $display("%s: words held L0..L15 and result slots:%s", what, used_line);
  $display("%s: live array words L0..L15 and result slots:%s", what, model_line);
endtask

// Node bank fill
// IPv6 routes of one VRF, each in a trie node of its own at the fill level. A dense route
// shares its parent with up to 15 others. A sparse route has a parent of its own, so its
// delete frees one word of the fill level and allocates nothing there.
static int fill_level;
static bit [11:0] fill_vrf;
static route_key_t fill_held[$];
static route_key_t fill_refused[$];

// The fill level is the bank of levels 8 to 15 with the fewest free words, the lowest on a
// tie. Only IPv6 routes reach these levels, so one VRF can fill any of them.
static task automatic fill_start(input bit [11:0] vrf);
  bit [31:0] data;
  bit [31:0] fewest;
  fewest = '1;
  for (int level = 8; level < NODE_LEVELS; level++) begin
    reg_read(REG_FREE_WORDS + 12'(4 * level), data);
    if (data < fewest) begin
      fewest = data;
      fill_level = level;
    end
  end
  fill_vrf = vrf;
  fill_held.delete();
  fill_refused.delete();
  $display("fill: level %0d has %0d free words, %0d of them for adds", fill_level, fewest,
           int'(fewest) - NODE_RESERVE);
endtask

static function automatic route_key_t fill_route(bit sparse, int index);
  bit [127:0] pfx;
  pfx = {sparse ? 16'h2002 : 16'h2001, 112'h0};
  pfx |= 128'(sparse ? 16 * index : index) << (128 - 4 * fill_level);
  return route_key(fill_vrf, V6, 4 * fill_level + 4, pfx);
endfunction

// Arrays an add needs, by bank and size, from the model's trie. The node of the route gets a
// result array one slot longer. Where the path leaves the trie, the last node on it gets a
// child array one word longer, and every new node above the route's level a child array of one.
static function automatic void add_needs(route_key_t key, output int banks[$],
                                         output int sizes[$]);
  int target;
  int level;
  trie_node_t node;
  banks.delete();
  sizes.delete();
  target = trie_level(key.fam, key.len);
  node = trie_node(key.vrf, key.fam, target, key.pfx);
  banks.push_back(RESULT_BANK);
  sizes.push_back(trie_has(node) ? node_prefixes[node] + 1 : 1);

  level = 0;
  while (level <= target && trie_has(trie_node(key.vrf, key.fam, level, key.pfx))) level++;
  for (int bank = level; bank <= target; bank++) begin
    banks.push_back(bank);
    if (bank == level && bank > 0)
      sizes.push_back(node_children[trie_node(key.vrf, key.fam, bank - 1, key.pfx)] + 1);
    else sizes.push_back(1);
  end
endfunction

// One add, with its outcome predicted from every bank it needs an array in. An array of one
// granule fits exactly when the model leaves a granule beside the delete reserve, because the
// add waits out the quarantine. A longer one needs a LARGEST_CLASS at least its size, which is
// exact only once the route engine is idle. A refused add must leave every FREE_WORDS as it
// was and its address answered as before.
static task automatic fill_add(input route_key_t key, input bit [19:0] nh, output bit ok,
                               output bit level_short);
  int banks[$];
  int sizes[$];
  bit fits;
  bit [31:0] largest;
  bit [31:0] free_before[RESULT_BANK+1];
  bit [31:0] data;
  bit [3:0] status;
  string runs;
  bit idle_read;
  int reserve;
  route_answer_t answer;

  // Prediction
  add_needs(key, banks, sizes);
  fits = 1'b1;
  level_short = 1'b0;
  runs = "";
  idle_read = 1'b0;
  foreach (sizes[i]) if (sizes[i] > 1) idle_read = 1'b1;
  if (idle_read) wait_engines_idle();
  foreach (banks[i]) begin
    if (sizes[i] > 1) begin
      reg_read(REG_LARGEST_CLASS + 12'(4 * banks[i]), largest);
    end else begin
      reserve = (banks[i] == RESULT_BANK) ? RESULT_RESERVE : NODE_RESERVE;
      largest = (bank_granules[banks[i]] - bank_used[banks[i]] > reserve) ? 1 : 0;
    end
    runs = {runs, $sformatf(" %0d:%0d/%0d", banks[i], sizes[i], largest)};
    if (largest < sizes[i]) begin
      fits = 1'b0;
      if (banks[i] == fill_level) level_short = 1'b1;
    end
  end
  if (!fits) begin
    if (!idle_read) wait_engines_idle();
    for (int bank = 0; bank <= RESULT_BANK; bank++)
    reg_read(REG_FREE_WORDS + 12'(4 * bank), free_before[bank]);
  end

  route_add(.vrf(key.vrf), .pfx(key.pfx), .len(key.len), .nh(nh), .fam(key.fam));
  last_status(status);
  ok = (status == ST_OK);
  if (ok != fits)
    fail($sformatf("add of %032h/%0d answered %0d, bank:needed/largest run%s", key.pfx,
                   key.len, status, runs));
  if (ok) begin
    fill_held.push_back(key);
    return;
  end

  // Refused add
  fill_refused.push_back(key);
  check_equal("status of a refused add", status, ST_FULL);
  if (!fits) begin
    wait_engines_idle();
    for (int bank = 0; bank <= RESULT_BANK; bank++) begin
      reg_read(REG_FREE_WORDS + 12'(4 * bank), data);
      if (data != free_before[bank])
        fail($sformatf("FREE_WORDS[%0d] moved from %0d to %0d over a table full", bank,
                       free_before[bank], data));
    end
  end
  answer = route_answer(key.vrf, key.fam, key.pfx, last_seq());
  expect_route(key.vrf, key.fam, key.pfx, answer.route_hit, answer.nh, answer.len);
endtask

// Whether the model proves a wholly free page in a node bank at every allocation of a batch
// of adds under one parent. Each node of the level above owns at most one array there (the
// growing node its old one while it copies), and the delete reserve holds 15 blocks. Adds
// wait out the quarantine before they give up, so arrays in quarantine do not count.
static function automatic bit fill_page_proved(int bank);
  return bank_granules[bank] / PAGE_GRANULES > bank_used[bank-1] + MAX_CHILD_ARRAY - 1;
endfunction

// Dense routes, parent after parent, until the first route of a new parent is refused for
// want of one word in the fill level. A parent whose next route is refused keeps what it has.
// The first route of a parent is predicted alone. Its other 15 go back to back while the
// model proves room for them, and one at a time with a prediction each once it cannot.
static task automatic fill_dense();
  int parent;
  int child;
  int adds;
  int batched;
  int first_seq;
  longint started;
  bit ok;
  bit level_short;
  bit [31:0] data;

  parent = 0;
  adds = 0;
  batched = 0;
  started = brl_tb.u_sb.cycle;
  do begin
    fill_add(fill_route(1'b0, 16 * parent), 20'(16 * parent), ok, level_short);
    child = 1;
    adds++;
    if (ok && fill_page_proved(fill_level) &&
        bank_granules[RESULT_BANK] - bank_used[RESULT_BANK] > RESULT_RESERVE + 16) begin
      first_seq = last_seq() + 1;
      for (; child < 16; child++) begin
        route_key_t key;
        key = fill_route(1'b0, 16 * parent + child);
        route_add(.vrf(key.vrf), .pfx(key.pfx), .len(key.len), .nh(20'(16 * parent + child)),
                  .fam(key.fam));
        fill_held.push_back(key);
      end
      wait_commands();
      for (int seq = first_seq; seq <= last_seq(); seq++)
      check_equal("status of an add with a wholly free page", brl_tb.u_sb.status_of_seq[seq],
                  ST_OK);
      adds += 15;
      batched += 15;
    end
    while (ok && child < 16) begin
      fill_add(fill_route(1'b0, 16 * parent + child), 20'(16 * parent + child), ok, level_short);
      child++;
      adds++;
    end
    parent++;
  end while ((ok || child > 1) && adds < 2 * bank_free_at_init[fill_level]);

  $display("fill: %0d dense adds, %0d back to back, in %0d clocks, %0d refused", adds, batched,
           brl_tb.u_sb.cycle - started, fill_refused.size());
  $display("fill: level %0d full after %0d parents, %0d clocks per route add", fill_level,
           parent, brl_tb.u_sb.route_add_clocks / brl_tb.u_sb.route_add_count);
  if (ok || child > 1) begin
    fail($sformatf("level %0d never refused a single word", fill_level));
    return;
  end
  if (!level_short) fail($sformatf("the last add was refused in a bank other than level %0d",
                                   fill_level));

  // Nothing is left for adds but the delete reserve
  wait_engines_idle();
  reg_read(REG_FREE_WORDS + 12'(4 * fill_level), data);
  check_equal("free words of the full level", data, NODE_RESERVE);
  check_equal("live words of the full level", bank_used[fill_level],
              bank_free_at_init[fill_level] - NODE_RESERVE);
endtask

// Routes of the fill out again, the newest first, all of them or the given count
static task automatic fill_clear(input int count = 0);
  if (count == 0) count = fill_held.size() + fill_refused.size();
  for (int i = fill_held.size() - 1; i >= 0 && count > 0; i--) begin
    if (!route_present(fill_held[i])) continue;
    route_del(.vrf(fill_held[i].vrf), .pfx(fill_held[i].pfx), .len(fill_held[i].len),
              .fam(fill_held[i].fam));
    count--;
  end
  foreach (fill_refused[i])
  if (count > 0 && route_present(fill_refused[i])) begin
    route_del(.vrf(fill_refused[i].vrf), .pfx(fill_refused[i].pfx), .len(fill_refused[i].len),
              .fam(fill_refused[i].fam));
    count--;
  end
  wait_commands();
endtask

// Drops routes whose add was answered table full
static task automatic forget_absent_routes();
  table_route_t kept[$];
  wait_commands();
  foreach (table_routes[i]) begin
    route_key_t key;
    key = route_key(table_routes[i].vrf, table_routes[i].fam, table_routes[i].len,
                    table_routes[i].pfx);
    if (route_present(key)) kept.push_back(table_routes[i]);
    else route_used.delete(key);
  end
  table_routes = kept;
endtask

// A table held near 90% of the result bank by random adds and deletes
static task automatic test_route_churn();
  int commands;
  int target;
  int first_full_used;
  int adds;
  int deletes;
  longint churn_start;

  commands = 50_000;
  void'($value$plusargs("COMMANDS=%d", commands));
  start_long(64);
  target = RESULT_SLOTS * 9 / 10;
  read_bank_sizes();
  brl_tb.u_sb.full_allowed = 1'b1;
  brl_tb.u_sb.full_packing_check = 1'b1;
  stream_on();

  // Fill to the target
  while (table_routes.size() < target) begin
    table_route_t route;
    route = fresh_route($urandom_range(9) == 0);
    table_add(route);
    table_routes.push_back(route);
    progress("route_churn fill", table_routes.size());
    if (table_routes.size() % 4096 == 0) forget_absent_routes();
    if (brl_tb.u_sb.full_count > 64) break;
  end
  forget_absent_routes();
  $display("route_churn: filled to %0d prefixes, %0d result slots in use, %0d table full by clock %0d",
           table_routes.size(), bank_used[RESULT_BANK], brl_tb.u_sb.full_count, brl_tb.u_sb.cycle);
  print_free_words("route_churn after fill");
  check_bank_words("route_churn after fill");

  // Adds and deletes around the target
  adds = 0;
  deletes = 0;
  churn_start = brl_tb.u_sb.cycle;
  for (int i = 1; i <= commands; i++) begin
    if (table_routes.size() == 0 || $urandom_range(99) < ((table_routes.size() < target) ? 60 : 40)) begin
      table_route_t route;
      route = fresh_route($urandom_range(9) == 0);
      table_add(route);
      table_routes.push_back(route);
      adds++;
    end else begin
      table_delete_random();
      deletes++;
    end
    progress("route_churn", i);
    if (i % 2048 == 0) forget_absent_routes();
  end
  forget_absent_routes();
  stream_off();
  $display("route_churn: %0d adds and %0d deletes in %0d clocks, %0d table full, %0d checked against the page rules",
           adds, deletes, brl_tb.u_sb.cycle - churn_start, brl_tb.u_sb.full_count,
           brl_tb.u_sb.full_packing_checked);
  $display("route_churn: highest result bank use before the first table full %0d of %0d slots (%.1f%%)",
           brl_tb.u_sb.peak_result_used, RESULT_SLOTS,
           100.0 * brl_tb.u_sb.peak_result_used / RESULT_SLOTS);
  print_free_words("route_churn after");
  check_bank_words("route_churn after");
  check_route_counts();
  probe_table_routes();
  run_probes("route_churn probes", 1'b1, 1'b0);

  // Empty the table
  while (table_routes.size() != 0) table_delete_random();
  check_bank_words("route_churn emptied");
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    bit [31:0] data;
    reg_read(REG_LARGEST_CLASS + 12'(4 * bank), data);
    if (data != PAGE_GRANULES)
      fail($sformatf("route_churn emptied: bank %0d largest class %0d", bank, data));
  end
  check_route_counts();
endtask

// Rated route capacity in random order: 256K IPv4 and 64K IPv6 /48s alone in their nodes
static task automatic test_cap_routes();
  int v4_target;
  int v6_target;
  int v4_added;
  int v6_added;
  longint load_start;
  table_route_t v6_routes[$];

  v4_target = RATED_V4_PREFIXES;
  v6_target = RATED_V6_48;
  void'($value$plusargs("V4_PREFIXES=%d", v4_target));
  void'($value$plusargs("V6_PREFIXES=%d", v6_target));
  start_long(64);
  stream_on();

  // One IPv6 /48 per level-11 node, mixed at random with realistic IPv4 prefixes
  v4_added = 0;
  v6_added = 0;
  load_start = brl_tb.u_sb.cycle;
  while (v4_added < v4_target || v6_added < v6_target) begin
    table_route_t route;
    if ($urandom_range(v4_target + v6_target - 1) < v6_target && v6_added < v6_target ||
        v4_added == v4_target) begin
      route = lone_v6_48(v6_added);
      v6_routes.push_back(route);
      v6_added++;
    end else begin
      route = fresh_route(V4);
      v4_added++;
    end
    table_add(route);
    table_routes.push_back(route);
    progress("cap_routes load", v4_added + v6_added);
  end
  wait_commands();
  $display("cap_routes: %0d IPv4 and %0d IPv6 prefixes in %0d clocks, %0d table full",
           route_count_v4, route_count_v6, brl_tb.u_sb.cycle - load_start,
           brl_tb.u_sb.full_count);
  print_free_words("cap_routes after load");
  stream_off();
  check_route_counts();
  if (route_count_v4 != v4_target || route_count_v6 != v6_target)
    fail($sformatf("%0d IPv4 and %0d IPv6 prefixes held, %0d and %0d added", route_count_v4,
                   route_count_v6, v4_target, v6_target));

  // Every prefix against the model
  probe_table_routes();
  run_probes("cap_routes probes", 1'b1, 1'b0);
endtask
