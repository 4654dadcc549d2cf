// Route engine reads that share the deep trie banks and the result bank with lookups

// Deep IPv6 lookups alternate with lookups that read no node, result or host bank, so that a
// deep bank serves a lookup in every other clock and the route engine gets the clocks between.
// Every update read then lands between two lookup reads of the same bank, and its data has to
// come back through the level's word register between the two searches.
static function automatic void stage_alternate_keys(acl_key_t deep[$], bit [11:0] empty_vrf);
  race_keys.delete();
  foreach (deep[i]) begin
    race_keys.push_back(deep[i]);
    race_keys.push_back(hazard_quiet_key(empty_vrf));
  end
endfunction

// In four VRFs, a /48 holds a level-12 node whose 30 prefixes (/49 to /52) fill its result
// array and whose 16 /56s give it a child array of 16 words in the level-13 bank. Four of the
// /56s carry a /60 and a /64 below them, down to level 15, and two carry host routes. Adds and
// deletes grow and shrink the arrays one entry at a time under the alternating lookups, then
// two VRFs are emptied, which collapses their paths.
static task automatic test_stage_deep_copy();
  table_route_t routes[$];
  bit present[$];
  bit [11:0] vrfs[4];
  bit [11:0] empty_vrf;
  bit [127:0] bases[4];
  acl_key_t deep[$];
  int order[$];
  int rounds;

  race_setup();
  thin_period = 1;
  hazard_serial = 0;
  hazard_idle_pairs = 0;
  rounds = 600;
  void'($value$plusargs("ROUNDS=%d", rounds));
  vrfs = '{12'd20, 12'd21, 12'(NUM_VRF / 2), 12'(NUM_VRF - 2)};
  empty_vrf = 12'(NUM_VRF - 1);

  // Route set
  foreach (vrfs[v]) begin
    table_route_t route;
    bases[v] = {16'h2001, 16'h0db8, 16'(16'h0100 + v), 80'b0};
    route.vrf = vrfs[v];
    route.fam = V6;
    for (int len = 49; len <= 52; len++) begin
      for (int k = 0; k < (1 << (len - 48)); k++) begin
        route.len = len;
        route.pfx = bases[v] | (128'(k) << (128 - len));
        routes.push_back(route);
      end
    end
    for (int n = 0; n < 16; n++) begin
      bit [127:0] under;
      route.len = 56;
      route.pfx = bases[v] | (128'(n) << 76) | (128'(n ^ 5) << 72);
      routes.push_back(route);
      under = route.pfx;
      if (n % 4 == 1) begin
        route.len = 60;
        route.pfx = under | (128'h3 << 68);
        routes.push_back(route);
        route.len = 64;
        route.pfx = route.pfx | (128'h7 << 64);
        routes.push_back(route);
      end
      if (n % 8 == 2) begin
        for (int h = 0; h < 4; h++) begin
          route.len = 128;
          route.pfx = under | 128'({$urandom(), $urandom()});
          routes.push_back(route);
        end
      end
    end
  end
  foreach (routes[i]) begin
    present.push_back(1'b0);
    deep.push_back(route_probe_key(routes[i]));
  end
  foreach (vrfs[v]) deep.push_back(route_key_of(vrfs[v], V6, bases[v] | 128'hffff_0001));
  deep.shuffle();
  stage_alternate_keys(deep, empty_vrf);

  // Covering /48s stay in place
  foreach (vrfs[v])
  route_add(.vrf(vrfs[v]), .pfx(bases[v]), .len(48), .nh(20'(20'h04800 + v)), .fam(V6));
  wait_commands();
  hazard_start();

  // Fill in random order, so that every array grows one entry at a time
  foreach (routes[i]) order.push_back(i);
  order.shuffle();
  foreach (order[j]) begin
    int i;
    i = order[j];
    route_add(.vrf(routes[i].vrf), .pfx(routes[i].pfx), .len(routes[i].len),
              .nh(hazard_next_hop()), .fam(V6));
    present[i] = 1'b1;
  end
  wait_commands();
  check_bank_words("stage_deep_copy full");

  // Grow and shrink, with result backpressure in the second half so that intake also idles
  for (int round = 0; round < rounds; round++) begin
    int i;
    if (round >= rounds / 2) hazard_pressure(round / 8);
    i = $urandom_range(routes.size() - 1);
    if (present[i]) begin
      route_del(.vrf(routes[i].vrf), .pfx(routes[i].pfx), .len(routes[i].len), .fam(V6));
      present[i] = 1'b0;
      if ($urandom_range(1) == 0) begin
        route_add(.vrf(routes[i].vrf), .pfx(routes[i].pfx), .len(routes[i].len),
                  .nh(hazard_next_hop()), .fam(V6));
        present[i] = 1'b1;
      end
    end else begin
      route_add(.vrf(routes[i].vrf), .pfx(routes[i].pfx), .len(routes[i].len),
                .nh(hazard_next_hop()), .fam(V6));
      present[i] = 1'b1;
    end
  end
  wait_commands();
  brl_tb.u_lookup.res_ready_percent = 100;

  // Two VRFs emptied, then half of one of them added back
  order.shuffle();
  foreach (order[j]) begin
    int i;
    i = order[j];
    if (routes[i].vrf != vrfs[1] && routes[i].vrf != vrfs[2]) continue;
    if (present[i])
      route_del(.vrf(routes[i].vrf), .pfx(routes[i].pfx), .len(routes[i].len), .fam(V6));
    present[i] = 1'b0;
  end
  foreach (vrfs[v])
  if (v == 1 || v == 2) route_del(.vrf(vrfs[v]), .pfx(bases[v]), .len(48), .fam(V6));
  order.shuffle();
  foreach (order[j]) begin
    int i;
    i = order[j];
    if (routes[i].vrf != vrfs[1] || $urandom_range(1) == 0) continue;
    route_add(.vrf(routes[i].vrf), .pfx(routes[i].pfx), .len(routes[i].len),
              .nh(hazard_next_hop()), .fam(V6));
    present[i] = 1'b1;
  end
  wait_commands();
  race_end();

  hazard_probe_routes("stage_deep_copy final", routes, empty_vrf);
  check_route_counts();
  check_bank_words("stage_deep_copy");
  foreach (vrfs[v])
  routes.push_back('{vrf: vrfs[v], fam: V6, len: 48, pfx: bases[v], nh: '0});
  hazard_check_emptied("stage_deep_copy emptied", routes);
  hazard_summary("stage_deep_copy");
  if (brl_tb.u_sb.latency_samples == 0) fail("stage_deep_copy: no lookup latency measured");
  else if (brl_tb.u_sb.latency_min != LOOKUP_LATENCY || brl_tb.u_sb.latency_max != LOOKUP_LATENCY)
    fail($sformatf("stage_deep_copy: latency %0d to %0d, expected %0d", brl_tb.u_sb.latency_min,
                   brl_tb.u_sb.latency_max, LOOKUP_LATENCY));
endtask
