// Level profile against the route tables of the long tests

// Part of every node bank kept free for page fragmentation, in percent. The
// small build's route_churn strands about 16% of L5 in runs too short for the
// arrays that want them, so we keep a quarter.
localparam int PROFILE_MARGIN_PERCENT = 25;

static int profile_worst[NODE_LEVELS];

static function automatic void profile_route(table_route_t route);
  profile_add(route.vrf, route.fam, route.len, route.pfx);
endfunction

// Fresh generator state, as start_long leaves it
static function automatic void profile_start();
  profile_clear();
  route_used.delete();
  table_setup();
endfunction

static function automatic void profile_end(string what, bit checked = 1'b1);
  string line;
  line = "";
  foreach (profile_need[level]) begin
    line = {line, $sformatf(" %0d", profile_need[level])};
    if (checked && profile_need[level] > profile_worst[level])
      profile_worst[level] = profile_need[level];
  end
  if (!checked) line = {line, " (not checked)"};
  $display("level_profile: %s needs L0..L15:%s", what, line);
endfunction

// The load, and every add of the command phases as if none were deleted
static function automatic void profile_perf_route_mix();
  profile_start();
  repeat (MIX_PREFIXES + MIX_STREAM_CMDS + MIX_SINGLE_CMDS) profile_route(fresh_route($urandom_range(4) == 0));
  profile_end("perf_route_mix");
endfunction

static function automatic void profile_cap_routes();
  int v4_added;
  int v6_added;
  profile_start();
  v4_added = 0;
  v6_added = 0;
  while (v4_added < RATED_V4_PREFIXES || v6_added < RATED_V6_48) begin
    if ($urandom_range(RATED_V4_PREFIXES + RATED_V6_48 - 1) < RATED_V6_48 &&
        v6_added < RATED_V6_48 || v4_added == RATED_V4_PREFIXES) begin
      profile_route(lone_v6_48(v6_added));
      v6_added++;
    end else begin
      profile_route(fresh_route(V4));
      v4_added++;
    end
  end
  profile_end("cap_routes");
endfunction

static function automatic void profile_cap_v6_48();
  profile_start();
  for (int i = 0; i < RATED_V6_48; i++) profile_route(lone_v6_48(i));
  repeat (RATED_V4_PREFIXES) profile_route(fresh_route(V4));
  profile_end("cap_v6_48");
endfunction

static function automatic void profile_rotated_fill();
  profile_start();
  for (int k = 0; k < 16; k++) begin
    for (int n = 0; n < ROTATED_NODES; n++) begin
      table_route_t route;
      route.vrf = 3;
      route.fam = V4;
      route.len = 24;
      route.pfx = v4(10, 8'(n >> 4), 8'(((n & 15) << 4) | k), 0);
      profile_route(route);
    end
  end
  profile_end("rotated_fill");
endfunction

// The fill only, because the churn holds the table at the same size. Its target of
// 90% of the result bank needs more node words than the small build has in all, and
// the test takes table full as the model allows it, so the count is only printed.
static function automatic void profile_route_churn();
  profile_start();
  repeat (RESULT_SLOTS * 9 / 10) profile_route(fresh_route($urandom_range(9) == 0));
  profile_end("route_churn", 1'b0);
endfunction

// The tables of make perf on each build. A table-full answer fails rotated_fill,
// perf_route_mix, cap_routes and cap_v6_48.
static task automatic test_level_profile();
  string need_line;
  string depth_line;
  bit [31:0] data;
  start();

  // Bank depths as the registers show them
  for (int level = 0; level < NODE_LEVELS; level++) begin
    reg_read(REG_FREE_WORDS + 12'(4 * level), data);
    check_equal($sformatf("FREE_WORDS[%0d] after reset", level), data, NODE_BANK_WORDS[level]);
  end

  // Largest need over the tables
  foreach (profile_worst[level]) profile_worst[level] = 0;
  profile_rotated_fill();
  if (LARGE_BUILD) begin
    profile_perf_route_mix();
    profile_cap_routes();
    profile_cap_v6_48();
  end else begin
    profile_route_churn();
  end

  // Need against depth less the margin and the delete reserve
  need_line  = "";
  depth_line = "";
  foreach (profile_worst[level]) begin
    int limit;
    limit = NODE_BANK_WORDS[level] * (100 - PROFILE_MARGIN_PERCENT) / 100 -
        MAX_CHILD_ARRAY * (MAX_CHILD_ARRAY - 1) / 2;
    need_line  = {need_line, $sformatf(" %0d", profile_worst[level])};
    depth_line = {depth_line, $sformatf(" %0d", NODE_BANK_WORDS[level])};
    if (profile_worst[level] > limit)
      fail($sformatf(
           "level %0d needs %0d node words, depth %0d less the margin and delete reserve leaves %0d",
           level,
           profile_worst[level],
           NODE_BANK_WORDS[level],
           limit
           ));
  end
  $display("level_profile: largest need L0..L15:%s", need_line);
  $display("level_profile: depth L0..L15:%s", depth_line);
  $display("level_profile: margin %0d%% of each depth plus the delete reserve of %0d words",
           PROFILE_MARGIN_PERCENT, MAX_CHILD_ARRAY * (MAX_CHILD_ARRAY - 1) / 2);
endtask
