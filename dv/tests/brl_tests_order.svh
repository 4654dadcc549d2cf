// Ordering rules where two requests meet on one entry, word or register

typedef struct {
  longint        request_clock;
  acl_key_t      key;
  route_answer_t route;
  acl_answer_t   acl;
} order_seen_t;

static bit order_watch;
static longint order_clock;
static longint order_request_clocks[$];
static acl_key_t order_request_keys[$];
static order_seen_t order_seen[$];
static longint order_last_beat_clock;
static longint order_cpl_clock;

// Lookups, results, last beats and completions by clock. The ports are sampled at the rising
// edge, before anything that the edge drives has changed.
static task automatic order_monitor();
  while (order_watch) begin
    @(posedge brl_tb.clk);
    order_clock++;
    if (!brl_tb.rst_n) begin
      order_request_clocks.delete();
      order_request_keys.delete();
      continue;
    end
    if (brl_tb.cmd_tvalid && brl_tb.cmd_tready && brl_tb.cmd_tlast)
      order_last_beat_clock = order_clock;
    if (brl_tb.cpl_tvalid && brl_tb.cpl_tready) order_cpl_clock = order_clock;
    if (brl_tb.res_valid && brl_tb.res_ready && order_request_clocks.size() != 0) begin
      order_seen_t seen;
      seen.request_clock = order_request_clocks.pop_front();
      seen.key = order_request_keys.pop_front();
      seen.route.route_hit = brl_tb.res_route_hit;
      seen.route.nh = brl_tb.res_nh;
      seen.route.len = brl_tb.res_len;
      seen.acl.acl_hit = brl_tb.res_acl_hit;
      seen.acl.rule = brl_tb.res_rule;
      seen.acl.action = brl_tb.res_action;
      order_seen.push_back(seen);
    end
    if (brl_tb.req_valid && brl_tb.req_ready) begin
      acl_key_t key;
      key.vrf = brl_tb.req_vrf;
      key.fam = brl_tb.req_fam;
      key.dst = brl_tb.req_dst;
      key.src = brl_tb.req_src;
      key.sport = brl_tb.req_sport;
      key.dport = brl_tb.req_dport;
      key.proto = brl_tb.req_proto;
      key.dscp = brl_tb.req_dscp;
      order_request_clocks.push_back(order_clock);
      order_request_keys.push_back(key);
    end
  end
endtask

static task automatic order_watch_start();
  order_watch = 1'b1;
  order_clock = 0;
  order_request_clocks.delete();
  order_request_keys.delete();
  order_seen.delete();
  order_last_beat_clock = -1;
  order_cpl_clock = -1;
  fork
    order_monitor();
  join_none
endtask

static task automatic order_wait_result(input longint request_clock);
  while (order_seen.size() == 0 || order_seen[$].request_clock < request_clock)
    @(posedge brl_tb.clk);
endtask

// Model answers of the current table, with no command in flight
static function automatic route_answer_t route_now(acl_key_t key);
  return route_answer(key.vrf, key.fam, key.dst, 32'h7fff_ffff);
endfunction

static function automatic acl_answer_t acl_now(acl_key_t key);
  return acl_answer(acl_active_set, key, brl_tb.u_sb.default_action);
endfunction

static function automatic string order_text(route_answer_t route, acl_answer_t acl);
  return $sformatf("route hit %0d nh 0x%05h len %0d, acl hit %0d rule 0x%04h action %0d",
                   route.route_hit, route.nh, route.len, acl.acl_hit, acl.rule, acl.action);
endfunction

// Lookups of one key transferred before the command's last beat must show the old table, and
// those transferred after its completion the new one. Lookups in between may show either, but
// never the old one after the new one.
static function automatic void order_check_window(
    string what, acl_key_t key, longint from_clock, longint last_beat, longint cpl_clock,
    longint to_clock, route_answer_t route_old, route_answer_t route_new,
    acl_answer_t acl_old, acl_answer_t acl_new, inout int edge_hits, inout int new_early);
  bit new_seen;
  bit edge_seen;
  new_seen  = 1'b0;
  edge_seen = 1'b0;
  foreach (order_seen[i]) begin
    order_seen_t seen;
    bit is_old;
    bit is_new;
    seen = order_seen[i];
    if (seen.request_clock < from_clock || seen.request_clock > to_clock || seen.key != key)
      continue;
    is_old = (seen.route == route_old) && (seen.acl == acl_old);
    is_new = (seen.route == route_new) && (seen.acl == acl_new);
    if (seen.request_clock < last_beat && !is_old)
      fail($sformatf("%s: lookup %0d clocks before the last beat saw %s", what,
                     last_beat - seen.request_clock,
                     order_text(seen.route, seen.acl)));
    if (seen.request_clock > cpl_clock && !is_new)
      fail($sformatf("%s: lookup %0d clocks after the completion saw %s, expected %s", what,
                     seen.request_clock - cpl_clock,
                     order_text(seen.route, seen.acl),
                     order_text(route_new, acl_new)));
    if (!is_old && !is_new)
      fail($sformatf("%s: lookup in flight saw %s, neither the old nor the new table", what,
                     order_text(seen.route, seen.acl)));
    if (new_seen && is_old && !is_new)
      fail($sformatf("%s: lookup in flight saw the old table after one saw the new", what));
    if (is_new && !is_old && !new_seen && seen.request_clock <= cpl_clock) new_early++;
    if (is_new && !is_old) new_seen = 1'b1;
    if (seen.request_clock == cpl_clock + 1) edge_seen = 1'b1;
  end
  if (edge_seen) edge_hits++;
endfunction

// One command with its completion held for hold clocks, while its key is looked up every clock
static task automatic order_edge_case(input string what, input command_request_t request,
                                      input acl_key_t key, input int hold, inout int edge_hits,
                                      inout int new_early, inout int cases);
  route_answer_t route_old;
  route_answer_t route_new;
  acl_answer_t acl_old;
  acl_answer_t acl_new;
  longint from_clock;
  longint last_beat;
  longint cpl_clock;
  int seq;

  wait_commands();
  race_keys = {key};
  idle(LOOKUP_LATENCY);
  @(negedge brl_tb.clk);
  from_clock = order_clock;
  route_old = route_now(key);
  acl_old = acl_now(key);

  brl_tb.u_cmd.cpl_ready_percent = 0;
  idle(2);
  queue_command(request);
  seq = last_seq();
  @(negedge brl_tb.clk);
  last_beat = order_last_beat_clock;
  idle(hold);
  brl_tb.u_cmd.cpl_ready_percent = 100;
  while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
  @(negedge brl_tb.clk);
  cpl_clock = order_cpl_clock;
  route_new = route_now(key);
  acl_new = acl_now(key);
  order_wait_result(cpl_clock + 24);
  order_check_window(what, key, from_clock, last_beat, cpl_clock, cpl_clock + 24, route_old,
                     route_new, acl_old, acl_new, edge_hits, new_early);
  cases++;
endtask

// Route, host-route and ACL commands, each with its completion held back, while the one key
// it changes is looked up in every clock
static task automatic test_order_flight_edges();
  bit [127:0] v6_net;
  bit [127:0] v6_host;
  acl_mask_t mask;
  acl_key_t rule_key;
  acl_key_t probes[8];
  command_request_t request;
  int rounds;
  int edge_hits;
  int new_early;
  int cases;

  race_setup();
  order_watch_start();
  rounds = 6;
  void'($value$plusargs("ROUNDS=%d", rounds));
  edge_hits = 0;
  new_early = 0;
  cases = 0;
  v6_net = 128'h2001_0db8_0021 << 80;
  v6_host = v6_net | 128'h99;
  mask = make_mask(1, 32, 32, 16, 16, 1, 0);
  rule_key = make_key(21, V4, v4(10, 21, 1, 1), v4(10, 22, 2, 2), 1000, 80, 6, 0);

  route_add(.vrf(21), .pfx(v4(10, 21, 0, 0)), .len(16), .nh(20'h21016));
  route_add(.vrf(21), .pfx(v6_net), .len(48), .nh(20'h21048), .fam(V6));
  acl_stage(.tuple(1), .key(make_key(21, V4, v4(10, 21, 9, 9), v4(10, 22, 9, 9), 1, 2, 6, 0)),
            .mask(mask), .prio(16'd50), .rule(16'h2150), .action(4'h5));
  acl_commit();
  wait_commands();

  probes[0] = route_key_of(21, V4, v4(10, 21, 5, 77));
  probes[1] = route_key_of(21, V6, v6_host);
  probes[2] = route_key_of(22, V4, v4(192, 0, 2, 1));
  probes[3] = route_key_of(21, V6, v6_net | (128'h5 << 64) | 128'h1);
  probes[4] = rule_key;
  race_start();

  for (int round = 0; round < rounds; round++) begin
    int hold;
    bit [19:0] nh;
    nh = 20'(round << 8);
    brl_tb.u_lookup.res_ready_percent = (round % 2 == 1) ? 60 : 100;

    // Route add and delete of a /24 under the /16
    hold = (round % 3 == 0) ? 0 : $urandom_range(150);
    request = route_request(OP_ROUTE_ADD, 21, v4(10, 21, 5, 0), 24, nh | 20'h24, V4);
    order_edge_case("route add /24", request, probes[0], hold, edge_hits, new_early, cases);
    request = route_request(OP_ROUTE_DEL, 21, v4(10, 21, 5, 0), 24, 0, V4);
    order_edge_case("route delete /24", request, probes[0], $urandom_range(150), edge_hits,
                    new_early, cases);

    // Host route add and delete under the /48
    request = route_request(OP_ROUTE_ADD, 21, v6_host, 128, nh | 20'h80, V6);
    order_edge_case("host route add", request, probes[1], hold, edge_hits, new_early, cases);
    request = route_request(OP_ROUTE_DEL, 21, v6_host, 128, 0, V6);
    order_edge_case("host route delete", request, probes[1], $urandom_range(150), edge_hits,
                    new_early, cases);

    // The /0 of an empty VRF, held in its root entry
    request = route_request(OP_ROUTE_ADD, 22, '0, 0, nh | 20'h00, V4);
    order_edge_case("route add /0", request, probes[2], hold, edge_hits, new_early, cases);
    request = route_request(OP_ROUTE_DEL, 22, '0, 0, 0, V4);
    order_edge_case("route delete /0", request, probes[2], $urandom_range(150), edge_hits,
                    new_early, cases);

    // A /64 four levels below the /48
    request = route_request(OP_ROUTE_ADD, 21, v6_net | (128'h5 << 64), 64, nh | 20'h64, V6);
    order_edge_case("route add /64", request, probes[3], hold, edge_hits, new_early, cases);
    request = route_request(OP_ROUTE_DEL, 21, v6_net | (128'h5 << 64), 64, 0, V6);
    order_edge_case("route delete /64", request, probes[3], $urandom_range(150), edge_hits,
                    new_early, cases);

    // Stage commands change no result, and the commit behind each changes the version
    request = acl_request(OP_ACL_ADD, 1, rule_key, mask, 16'(100 + round), 16'h2100 + 16'(round),
                          4'(round + 1));
    order_edge_case("stage add", request, probes[4], $urandom_range(150), edge_hits, new_early,
                    cases);
    request = '0;
    request.opcode = OP_ACL_COMMIT;
    order_edge_case("commit of a stage add", request, probes[4], hold, edge_hits, new_early,
                    cases);
    request = acl_request(OP_ACL_DEL, 1, rule_key, mask, 0, 0, 0);
    order_edge_case("stage delete", request, probes[4], $urandom_range(150), edge_hits,
                    new_early, cases);
    request = '0;
    request.opcode = OP_ACL_COMMIT;
    order_edge_case("commit of a stage delete", request, probes[4], $urandom_range(150),
                    edge_hits, new_early, cases);
    order_edge_case("commit with nothing staged", request, probes[4], hold, edge_hits, new_early,
                    cases);
  end
  race_end();
  order_watch = 1'b0;
  check_route_counts();
  check_acl_counts();
  $display("order_flight_edges: %0d commands, %0d with a lookup in the clock after the completion",
           cases, edge_hits);
  $display("order_flight_edges: %0d commands showed their effect to a lookup before the completion",
           new_early);
  if (edge_hits < cases / 2)
    fail($sformatf("only %0d of %0d commands had a lookup right after the completion", edge_hits,
                   cases));
  if (new_early == 0) fail("no lookup in flight ever saw a command take effect");
  race_summary("order_flight_edges");
endtask

// Two route commands back to back, where the second one changes a word that a lookup reads
// later in the pipeline than the word of the first. A lookup that read the first word before
// its change and the second after its change would see the second command without the first,
// which no table in command order gives.
static task automatic order_pair(input command_request_t setup[$], input command_request_t pair[$],
                                 input command_request_t undo[$], input acl_key_t keys[$],
                                 inout int overlapped);
  int first_seq;
  foreach (setup[i]) queue_command(setup[i]);
  wait_commands();
  race_keys = keys;
  idle(LOOKUP_LATENCY);
  queue_command(pair[0]);
  first_seq = last_seq();
  queue_command(pair[1]);
  @(negedge brl_tb.clk);
  if (brl_tb.u_sb.completed_seq < first_seq) overlapped++;
  wait_commands();
  idle(LOOKUP_LATENCY);
  foreach (undo[i]) queue_command(undo[i]);
  wait_commands();
endtask

static task automatic test_order_route_depth();
  int rounds;
  int pairs;
  int overlapped;

  race_setup();
  rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));
  pairs = 0;
  overlapped = 0;
  race_start();

  for (int round = 0; round < rounds; round++) begin
    bit [11:0] vrf;
    bit [127:0] net;
    bit [127:0] sibling;
    bit [127:0] host;
    bit [127:0] p32;
    bit [19:0] nh;
    command_request_t setup[$];
    command_request_t pair[$];
    command_request_t undo[$];
    acl_key_t keys[$];

    vrf = 12'(30 + round);
    nh = 20'(round << 12);
    net = {16'h2001, 16'h0db8, 16'(round), 16'h0064, 64'b0};
    sibling = net ^ (128'h1 << 64);
    host = net | {64'b0, $urandom(), $urandom()};
    p32 = v4(10, 8'(30 + round), 8'($urandom_range(255)), 8'($urandom_range(127) * 2));
    brl_tb.u_lookup.res_ready_percent = (round % 2 == 1) ? 70 : 100;

    // Host route add, then a delete of the /64 above it that keeps a sibling in its node
    setup = {route_request(OP_ROUTE_ADD, vrf, net, 64, nh | 20'h1, V6),
             route_request(OP_ROUTE_ADD, vrf, sibling, 64, nh | 20'h2, V6)};
    pair = {route_request(OP_ROUTE_ADD, vrf, host, 128, nh | 20'h3, V6),
            route_request(OP_ROUTE_DEL, vrf, net, 64, 0, V6)};
    undo = {route_request(OP_ROUTE_DEL, vrf, host, 128, 0, V6)};
    keys = {route_key_of(vrf, V6, host), route_key_of(vrf, V6, host ^ 128'h1)};
    order_pair(setup, pair, undo, keys, overlapped);

    // IPv6 /0 add, then the /64 delete
    setup = {route_request(OP_ROUTE_ADD, vrf, net, 64, nh | 20'h4, V6)};
    pair = {route_request(OP_ROUTE_ADD, vrf, '0, 0, nh | 20'h5, V6),
            route_request(OP_ROUTE_DEL, vrf, net, 64, 0, V6)};
    undo = {route_request(OP_ROUTE_DEL, vrf, '0, 0, 0, V6)};
    keys = {route_key_of(vrf, V6, host ^ 128'h1)};
    order_pair(setup, pair, undo, keys, overlapped);

    // IPv6 /16 add at level 3, then the /64 delete at level 15
    setup = {route_request(OP_ROUTE_ADD, vrf, net, 64, nh | 20'h6, V6)};
    pair = {route_request(OP_ROUTE_ADD, vrf, net, 16, nh | 20'h7, V6),
            route_request(OP_ROUTE_DEL, vrf, net, 64, 0, V6)};
    undo = {route_request(OP_ROUTE_DEL, vrf, net, 16, 0, V6)};
    keys = {route_key_of(vrf, V6, host)};
    order_pair(setup, pair, undo, keys, overlapped);

    // IPv4 /8 add at level 1, then a /32 delete at level 7 that keeps its sibling
    setup = {route_request(OP_ROUTE_ADD, vrf, p32, 32, nh | 20'h8, V4),
             route_request(OP_ROUTE_ADD, vrf, p32 ^ 128'h1, 32, nh | 20'h9, V4)};
    pair = {route_request(OP_ROUTE_ADD, vrf, p32, 8, nh | 20'hA, V4),
            route_request(OP_ROUTE_DEL, vrf, p32, 32, 0, V4)};
    undo = {route_request(OP_ROUTE_DEL, vrf, p32, 8, 0, V4)};
    keys = {route_key_of(vrf, V4, p32)};
    order_pair(setup, pair, undo, keys, overlapped);

    // IPv4 /0 add, then the /32 delete
    setup = {route_request(OP_ROUTE_ADD, vrf, p32, 32, nh | 20'hB, V4)};
    pair = {route_request(OP_ROUTE_ADD, vrf, '0, 0, nh | 20'hC, V4),
            route_request(OP_ROUTE_DEL, vrf, p32, 32, 0, V4)};
    undo = {route_request(OP_ROUTE_DEL, vrf, '0, 0, 0, V4),
            route_request(OP_ROUTE_DEL, vrf, p32 ^ 128'h1, 32, 0, V4)};
    keys = {route_key_of(vrf, V4, p32)};
    order_pair(setup, pair, undo, keys, overlapped);

    // The other way round: a deep add, then the delete of the covering /0
    setup = {route_request(OP_ROUTE_ADD, vrf, '0, 0, nh | 20'hD, V4)};
    pair = {route_request(OP_ROUTE_ADD, vrf, p32, 32, nh | 20'hE, V4),
            route_request(OP_ROUTE_DEL, vrf, '0, 0, 0, V4)};
    undo = {route_request(OP_ROUTE_DEL, vrf, p32, 32, 0, V4)};
    keys = {route_key_of(vrf, V4, p32), route_key_of(vrf, V4, p32 ^ 128'h1)};
    order_pair(setup, pair, undo, keys, overlapped);

    // A /64 add, then the delete of the host route below it
    setup = {route_request(OP_ROUTE_ADD, vrf, host, 128, nh | 20'hF, V6)};
    pair = {route_request(OP_ROUTE_ADD, vrf, net, 64, nh | 20'h10, V6),
            route_request(OP_ROUTE_DEL, vrf, host, 128, 0, V6)};
    undo = {route_request(OP_ROUTE_DEL, vrf, net, 64, 0, V6),
            route_request(OP_ROUTE_DEL, vrf, sibling, 64, 0, V6)};
    keys = {route_key_of(vrf, V6, host)};
    order_pair(setup, pair, undo, keys, overlapped);
    pairs += 7;
  end
  race_end();
  check_route_counts();
  check_bank_words("order_route_depth");
  $display("order_route_depth: %0d command pairs, %0d with the second taken before the first completed",
           pairs, overlapped);
  if (overlapped < pairs / 2)
    fail($sformatf("only %0d of %0d command pairs were in flight together", overlapped, pairs));
  race_summary("order_route_depth");
endtask

// Stage commands that meet on one key inside one batch, commits with nothing staged, and
// stage commands right behind a commit
static task automatic test_order_acl_batch();
  acl_mask_t mask;
  acl_key_t keys[6];
  bit [31:0] status;
  bit version;
  int seqs[$];
  bit [3:0] expected[$];
  int rounds;

  race_setup();
  table_setup();
  rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));
  mask = tuple_mask_for(2);
  foreach (keys[i]) begin
    keys[i] = fresh_rule_key(2);
    race_keys.push_back(keys[i]);
  end
  race_keys.push_back(fresh_rule_key(2));
  race_start();

  acl_stage(.tuple(2), .key(keys[0]), .mask(mask), .prio(16'd400), .rule(16'h4000),
            .action(4'h4));
  acl_stage(.tuple(2), .key(keys[2]), .mask(mask), .prio(16'd402), .rule(16'h4002),
            .action(4'h2));
  acl_commit();
  wait_commands();

  for (int round = 0; round < rounds; round++) begin
    bit [15:0] rule_base;
    rule_base = 16'h4100 + 16'(round << 4);
    brl_tb.u_lookup.res_ready_percent = (round % 2 == 1) ? 50 : 100;
    seqs.delete();
    expected.delete();

    // keys[0] is live: two deletes, an add that replaces it and a second add
    acl_stage_del(.tuple(2), .key(keys[0]), .mask(mask));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    acl_stage_del(.tuple(2), .key(keys[0]), .mask(mask));
    seqs.push_back(last_seq());
    expected.push_back(ST_NOT_FOUND);
    acl_stage(.tuple(2), .key(keys[0]), .mask(mask), .prio(16'(500 + round)),
              .rule(rule_base | 16'h0), .action(4'(round)));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    acl_stage(.tuple(2), .key(keys[0]), .mask(mask), .prio(16'd1), .rule(16'hBAD0),
              .action(4'hB));
    seqs.push_back(last_seq());
    expected.push_back(ST_DUPLICATE);

    // keys[1] is absent: an add, two deletes, so it never matches
    acl_stage(.tuple(2), .key(keys[1]), .mask(mask), .prio(16'hFFFF), .rule(16'hBAD1),
              .action(4'hB));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    acl_stage_del(.tuple(2), .key(keys[1]), .mask(mask));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    acl_stage_del(.tuple(2), .key(keys[1]), .mask(mask));
    seqs.push_back(last_seq());
    expected.push_back(ST_NOT_FOUND);

    // keys[2] is live and goes, keys[3] comes, each in the same batch
    acl_stage_del(.tuple(2), .key(keys[2]), .mask(mask));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    acl_stage(.tuple(2), .key(keys[3]), .mask(mask), .prio(16'd403), .rule(rule_base | 16'h3),
              .action(4'h3));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    acl_commit();

    // Right behind the commit: keys[4] staged, which the next commit only may show
    acl_stage(.tuple(2), .key(keys[4]), .mask(mask), .prio(16'd404), .rule(rule_base | 16'h4),
              .action(4'h6));
    seqs.push_back(last_seq());
    expected.push_back(ST_OK);
    wait_commands();
    foreach (seqs[i])
    check_equal($sformatf("round %0d stage command %0d status", round, i),
                brl_tb.u_sb.status_of_seq[seqs[i]], expected[i]);
    idle(LOOKUP_LATENCY);

    // Commits with nothing staged, alone and back to back. Each flips the active version.
    acl_commit();
    wait_commands();
    reg_read(REG_STATUS, status);
    version = status[3];
    check_equal("STATUS version after a commit", version, acl_active_version);
    acl_commit();
    wait_commands();
    reg_read(REG_STATUS, status);
    check_equal("STATUS version after a commit with nothing staged", status[3], !version);
    acl_commit();
    acl_commit();
    wait_commands();
    reg_read(REG_STATUS, status);
    check_equal("STATUS version after two commits with nothing staged", status[3], !version);
    check_acl_counts();

    // Back to the start for the next round
    acl_stage_del(.tuple(2), .key(keys[3]), .mask(mask));
    acl_stage_del(.tuple(2), .key(keys[4]), .mask(mask));
    acl_stage(.tuple(2), .key(keys[2]), .mask(mask), .prio(16'd402), .rule(rule_base | 16'h2),
              .action(4'h2));
    acl_commit();
    wait_commands();
  end
  wait_commands();
  idle(100);
  race_end();
  check_acl_counts();
  race_summary("order_acl_batch");
endtask

// A commit queued right behind an add whose cuckoo path runs the whole of an 8-link line, so
// that the commit waits while rules move, then a stage delete of a line rule
static task automatic test_order_commit_in_chain();
  acl_mask_t mask;
  acl_key_t base;
  bit [31:0] home;
  bit [15:0] rule_index;
  int met;
  int inserts;

  race_setup();
  brl_tb.u_sb.full_allowed = 1'b1;
  inserts = 3;
  void'($value$plusargs("ROUNDS=%d", inserts));
  mask = make_mask(1, 32, 32, 16, 16, 1, 0);
  base = make_key(11, V4, v4(10, 11, 0, 0), v4(192, 168, 11, 0), 0, 0, 17, 0);
  rule_index = 16'h0B00;
  met = 0;

  race_start();
  chain_build(3, 8, base, mask, rule_index, home);
  race_keys = chain_keys;
  for (int i = 0; i < inserts; i++) begin
    acl_key_t key;
    int add_seq;
    longint add_accepted;
    key = acl_aimed(base, mask, home);
    race_keys.push_back(key);
    acl_stage(.tuple(3), .key(key), .mask(mask), .prio(16'($urandom())), .rule(rule_index++),
              .action(4'($urandom())));
    add_seq = last_seq();
    @(negedge brl_tb.clk);
    add_accepted = brl_tb.u_sb.cycle;

    // The commit right behind the add
    acl_commit();
    @(negedge brl_tb.clk);
    if (!brl_tb.u_sb.status_of_seq.exists(add_seq)) met++;
    while (brl_tb.u_sb.completed_seq < add_seq) @(posedge brl_tb.clk);
    $display("order_commit_in_chain: add %0d answered %0d after about %0d clocks", i,
             brl_tb.u_sb.status_of_seq[add_seq], brl_tb.u_sb.cycle - add_accepted);

    // A rule of the line, which the add may have moved, staged for delete and committed
    acl_stage_del(.tuple(3), .key(chain_keys[i]), .mask(mask));
    acl_commit();
    wait_commands();
    idle(LOOKUP_LATENCY);
  end
  wait_commands();
  race_end();
  check_acl_counts();
  $display("order_commit_in_chain: %0d of %0d commits were taken while the add before them ran",
           met, inserts);
  if (met == 0) fail("no commit was taken while a displacing add ran");
  race_summary("order_commit_in_chain");
endtask

// Registers read and cleared while commands are in flight
static task automatic test_order_registers();
  bit [31:0] saved[$];
  bit [31:0] data;
  bit [11:0] kept[$];
  int seq;

  race_setup();
  table_setup();
  reg_write(REG_CONTROL, 32'h9);
  race_keys.push_back(route_key_of(25, V4, v4(10, 25, 1, 1)));
  race_keys.push_back(route_key_of(25, V6, 128'h2001_0db8_0025 << 80));
  race_start();

  // Some of everything, then a failed add for LAST_ERROR
  route_add(.vrf(25), .pfx(v4(10, 25, 0, 0)), .len(16), .nh(20'h25016));
  route_add(.vrf(25), .pfx(128'h2001_0db8_0025 << 80), .len(48), .nh(20'h25048), .fam(V6));
  route_add(.vrf(25), .pfx(128'h2001_0db8_0025 << 80), .len(128), .nh(20'h25128), .fam(V6));
  for (int i = 0; i < 6; i++) begin
    acl_key_t key;
    key = fresh_rule_key(i % 2);
    race_keys.push_back(key);
    acl_stage(.tuple(i % 2), .key(key), .mask(tuple_mask_for(i % 2)), .prio(16'(i)),
              .rule(16'h2500 + 16'(i)), .action(4'(i)));
  end
  acl_commit();
  route_add(.vrf(25), .pfx(v4(10, 25, 0, 0)), .len(16), .nh(20'h00001));
  check_acl_counts();
  check_bank_words("order_registers");

  // Occupancy, free space and LAST_ERROR do not move with a counter clear
  kept = {REG_ROUTES_V4, REG_ROUTES_V6, REG_HOST_ROUTES, REG_ACL_V0, REG_ACL_V1, REG_LAST_ERROR,
          REG_CONTROL};
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    kept.push_back(REG_FREE_WORDS + 12'(4 * bank));
    kept.push_back(REG_LARGEST_CLASS + 12'(4 * bank));
  end
  saved.delete();
  foreach (kept[i]) begin
    reg_read(kept[i], data);
    saved.push_back(data);
  end

  // The clear meets a route add whose completion is held off
  brl_tb.u_cmd.cpl_ready_percent = 0;
  route_add(.vrf(25), .pfx(v4(10, 25, 7, 0)), .len(24), .nh(20'h25024));
  seq = last_seq();
  idle(200);
  reg_write(REG_CONTROL, 32'h0000_0109);
  foreach (kept[i]) begin
    reg_read(kept[i], data);
    if (kept[i] == REG_ROUTES_V4) begin
      if (data != saved[i] && data != saved[i] + 1)
        fail($sformatf("ROUTES_V4 read %0d with one add in flight over %0d routes", data,
                       saved[i]));
    end else if (kept[i] >= REG_FREE_WORDS && kept[i] < REG_LARGEST_CLASS) begin
      if (data > saved[i])
        fail($sformatf("0x%03h rose from %0d to %0d with an add in flight", kept[i], saved[i],
                       data));
    end else if (kept[i] < REG_FREE_WORDS) begin
      check_equal($sformatf("0x%03h after a counter clear", kept[i]), data, saved[i]);
    end
  end
  reg_expect(REG_CPL_OK, 0, "CPL_OK after a clear with a completion held");
  reg_expect(REG_CPL_DUPLICATE, 0, "CPL_DUPLICATE after a clear");

  // The held completion counts once it is transferred, and the route count includes the add
  brl_tb.u_cmd.cpl_ready_percent = 100;
  expect_status(seq, ST_OK, "route add across a counter clear");
  reg_expect(REG_CPL_OK, 1, "CPL_OK after the held completion");
  check_route_counts();

  // A read after a commit's completion shows the new active version
  for (int i = 0; i < 4; i++) begin
    acl_commit();
    seq = last_seq();
    while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
    reg_read(REG_STATUS, data);
    check_equal("STATUS version read right after a commit", data[3], acl_active_version);
  end

  // Route counts read right after each completion include it
  for (int i = 0; i < 8; i++) begin
    if (i % 2 == 0) route_add(.vrf(25), .pfx(v4(10, 25, 8'(i), 128)), .len(25), .nh(20'(i)));
    else route_del(.vrf(25), .pfx(v4(10, 25, 8'(i - 1), 128)), .len(25));
    seq = last_seq();
    while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
    reg_expect(REG_ROUTES_V4, route_count_v4, "ROUTES_V4 read right after a completion");
  end
  race_end();
  check_acl_counts();
  race_summary("order_registers");
endtask
