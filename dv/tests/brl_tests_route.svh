// Route table tests

static task automatic test_route_directed();
  bit [127:0] v6_base;
  int seq;

  start();
  v6_base = 128'h2001_0db8_0012_3400_0000_0000_0000_0000;

  // Empty table misses
  expect_route(1, V4, v4(10, 1, 2, 3), 0, 0, 0);
  expect_route(1, V6, v6_base, 0, 0, 0);

  // IPv4 lengths in VRF 1
  route_add(.vrf(1), .pfx(v4(0, 0, 0, 0)), .len(0), .nh(20'h00001));
  route_add(.vrf(1), .pfx(v4(128, 0, 0, 0)), .len(1), .nh(20'h00002));
  route_add(.vrf(1), .pfx(v4(160, 0, 0, 0)), .len(4), .nh(20'h00003));
  route_add(.vrf(1), .pfx(v4(168, 0, 0, 0)), .len(5), .nh(20'h00004));
  route_add(.vrf(1), .pfx(v4(172, 16, 0, 0)), .len(12), .nh(20'h00005));
  route_add(.vrf(1), .pfx(v4(10, 1, 2, 3)), .len(32), .nh(20'h00006));
  route_add(.vrf(1), .pfx(v4(10, 1, 2, 0)), .len(24), .nh(20'h00007));
  route_add(.vrf(1), .pfx(v4(10, 1, 2, 4)), .len(31), .nh(20'h00008));
  wait_commands();

  expect_route(1, V4, v4(10, 1, 2, 3), 1, 20'h00006, 32);
  expect_route(1, V4, v4(10, 1, 2, 5), 1, 20'h00008, 31);
  expect_route(1, V4, v4(10, 1, 2, 9), 1, 20'h00007, 24);
  expect_route(1, V4, v4(10, 9, 9, 9), 1, 20'h00001, 0);
  expect_route(1, V4, v4(200, 0, 0, 1), 1, 20'h00002, 1);
  expect_route(1, V4, v4(165, 0, 0, 1), 1, 20'h00003, 4);
  expect_route(1, V4, v4(175, 0, 0, 1), 1, 20'h00004, 5);
  expect_route(1, V4, v4(172, 31, 0, 1), 1, 20'h00005, 12);
  expect_route(1, V4, {96'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF, 32'h0A01_0203}, 1, 20'h00006, 32);

  // Other VRFs and the other family stay apart
  expect_route(2, V4, v4(10, 1, 2, 3), 0, 0, 0);
  expect_route(1, V6, 128'h0A01_0203 << 96, 0, 0, 0);

  // IPv6 lengths in VRF 2
  route_add(.vrf(2), .pfx('0), .len(0), .nh(20'h00101), .fam(V6));
  route_add(.vrf(2), .pfx(128'h8000 << 112), .len(1), .nh(20'h00102), .fam(V6));
  route_add(.vrf(2), .pfx(128'h2000 << 112), .len(4), .nh(20'h00103), .fam(V6));
  route_add(.vrf(2), .pfx(128'h2000 << 112), .len(5), .nh(20'h00104), .fam(V6));
  route_add(.vrf(2), .pfx(v6_base), .len(48), .nh(20'h00105), .fam(V6));
  route_add(.vrf(2), .pfx(v6_base | (128'h5678 << 64)), .len(64), .nh(20'h00106), .fam(V6));
  route_add(.vrf(2), .pfx(v6_base | (128'h5678 << 64) | 128'h1), .len(128), .nh(20'h00107),
            .fam(V6));
  route_add(.vrf(2), .pfx(v6_base | (128'h5678 << 64)), .len(63), .nh(20'h00108), .fam(V6));
  wait_commands();

  expect_route(2, V6, v6_base | (128'h5678 << 64) | 128'h1, 1, 20'h00107, 128);
  expect_route(2, V6, v6_base | (128'h5678 << 64) | 128'h2, 1, 20'h00106, 64);
  expect_route(2, V6, v6_base | (128'h5679 << 64), 1, 20'h00108, 63);
  expect_route(2, V6, v6_base | (128'h9999 << 64), 1, 20'h00105, 48);
  expect_route(2, V6, 128'h2100 << 112, 1, 20'h00104, 5);
  expect_route(2, V6, 128'h2800 << 112, 1, 20'h00103, 4);
  expect_route(2, V6, 128'hF000 << 112, 1, 20'h00102, 1);
  expect_route(2, V6, 128'h0001 << 112, 1, 20'h00101, 0);

  // Duplicates keep the first next hop
  route_add(.vrf(1), .pfx(v4(10, 1, 2, 99)), .len(24), .nh(20'h0BEEF));
  seq = last_seq();
  expect_status(seq, ST_DUPLICATE, "IPv4 duplicate");
  route_add(.vrf(2), .pfx(v6_base), .len(48), .nh(20'h0BEEF), .fam(V6));
  seq = last_seq();
  expect_status(seq, ST_DUPLICATE, "IPv6 duplicate");
  route_add(.vrf(2), .pfx(v6_base | (128'h5678 << 64) | 128'h1), .len(128), .nh(20'h0BEEF),
            .fam(V6));
  seq = last_seq();
  expect_status(seq, ST_DUPLICATE, "host duplicate");
  expect_route(1, V4, v4(10, 1, 2, 77), 1, 20'h00007, 24);

  // Deletes of absent prefixes
  route_del(.vrf(1), .pfx(v4(10, 1, 3, 0)), .len(24));
  seq = last_seq();
  expect_status(seq, ST_NOT_FOUND, "absent IPv4 delete");
  route_del(.vrf(3), .pfx(v4(10, 1, 2, 0)), .len(24));
  seq = last_seq();
  expect_status(seq, ST_NOT_FOUND, "delete in empty VRF");
  route_del(.vrf(2), .pfx(v6_base), .len(47), .fam(V6));
  seq = last_seq();
  expect_status(seq, ST_NOT_FOUND, "absent IPv6 delete");
  route_del(.vrf(2), .pfx(v6_base | 128'h2), .len(128), .fam(V6));
  seq = last_seq();
  expect_status(seq, ST_NOT_FOUND, "absent host delete");

  // Real deletes
  route_del(.vrf(1), .pfx(v4(10, 1, 2, 3)), .len(32));
  route_del(.vrf(2), .pfx(v6_base | (128'h5678 << 64)), .len(64), .fam(V6));
  route_del(.vrf(1), .pfx(v4(172, 16, 99, 99)), .len(12));
  seq = last_seq();
  expect_status(seq, ST_OK, "delete with host bits set");
  expect_route(1, V4, v4(172, 31, 0, 1), 1, 20'h00004, 5);
  expect_route(1, V4, v4(10, 1, 2, 3), 1, 20'h00007, 24);
  expect_route(2, V6, v6_base | (128'h5678 << 64) | 128'h2, 1, 20'h00108, 63);
  expect_route(2, V6, v6_base | (128'h5678 << 64) | 128'h1, 1, 20'h00107, 128);

  // Same prefixes in a high VRF
  route_add(.vrf(12'(NUM_VRF - 1)), .pfx(v4(10, 1, 2, 0)), .len(24), .nh(20'hFFFFF));
  route_add(.vrf(12'(NUM_VRF - 1)), .pfx(v6_base), .len(48), .nh(20'h12345), .fam(V6));
  wait_commands();
  expect_route(12'(NUM_VRF - 1), V4, v4(10, 1, 2, 200), 1, 20'hFFFFF, 24);
  expect_route(12'(NUM_VRF - 1), V6, v6_base | 128'h77, 1, 20'h12345, 48);
  expect_route(12'(NUM_VRF - 2), V4, v4(10, 1, 2, 200), 0, 0, 0);

  // Random probes across everything above
  repeat (400) lookup_stream_once();
endtask

static task automatic lookup_stream_once();
  acl_key_t key;
  int index;
  index = $urandom_range(route_probes.size() - 1);
  key   = route_probes[index];
  lookup(key.vrf, key.fam, inside_prefix(key.fam, key.dst, route_probe_len[index]));
endtask

static task automatic test_route_delete_corner();
  bit [127:0] v6_host;

  start();
  fork
    lookup_stream();
  join_none

  // /0, /16 and /32 in VRF 5, then the middle goes
  route_add(.vrf(5), .pfx(v4(0, 0, 0, 0)), .len(0), .nh(20'h00050));
  route_add(.vrf(5), .pfx(v4(10, 0, 0, 0)), .len(16), .nh(20'h00516));
  route_add(.vrf(5), .pfx(v4(10, 0, 0, 1)), .len(32), .nh(20'h00532));
  wait_commands();
  expect_route(5, V4, v4(10, 0, 0, 1), 1, 20'h00532, 32);
  expect_route(5, V4, v4(10, 0, 7, 7), 1, 20'h00516, 16);
  route_del(.vrf(5), .pfx(v4(10, 0, 0, 0)), .len(16));
  wait_commands();
  expect_route(5, V4, v4(10, 0, 0, 1), 1, 20'h00532, 32);
  expect_route(5, V4, v4(10, 0, 7, 7), 1, 20'h00050, 0);
  expect_route(5, V4, v4(10, 0, 0, 0), 1, 20'h00050, 0);

  // IPv6 /0, /64 and /128 in the same VRF with the /64 deleted
  v6_host = 128'h2001_0db8_aaaa_bbbb_0000_0000_0000_0001;
  route_add(.vrf(5), .pfx('0), .len(0), .nh(20'h00060), .fam(V6));
  route_add(.vrf(5), .pfx(v6_host), .len(64), .nh(20'h00664), .fam(V6));
  route_add(.vrf(5), .pfx(v6_host), .len(128), .nh(20'h06128), .fam(V6));
  wait_commands();
  expect_route(5, V6, v6_host, 1, 20'h06128, 128);
  expect_route(5, V6, v6_host ^ 128'h2, 1, 20'h00664, 64);
  route_del(.vrf(5), .pfx(v6_host), .len(64), .fam(V6));
  wait_commands();
  expect_route(5, V6, v6_host, 1, 20'h06128, 128);
  expect_route(5, V6, v6_host ^ 128'h2, 1, 20'h00060, 0);
  expect_route(5, V4, v4(10, 0, 0, 1), 1, 20'h00532, 32);

  // IPv6 /0, /32 and /128 on one address in VRF 7, then the /32 goes
  route_add(.vrf(7), .pfx('0), .len(0), .nh(20'h00700), .fam(V6));
  route_add(.vrf(7), .pfx(v6_host), .len(32), .nh(20'h00732), .fam(V6));
  route_add(.vrf(7), .pfx(v6_host), .len(128), .nh(20'h07128), .fam(V6));
  wait_commands();
  expect_route(7, V6, v6_host, 1, 20'h07128, 128);
  expect_route(7, V6, v6_host ^ 128'h1, 1, 20'h00732, 32);
  route_del(.vrf(7), .pfx(v6_host), .len(32), .fam(V6));
  wait_commands();
  expect_route(7, V6, v6_host, 1, 20'h07128, 128);
  expect_route(7, V6, v6_host ^ 128'h1, 1, 20'h00700, 0);
  expect_route(7, V6, ~v6_host, 1, 20'h00700, 0);

  // The host route goes, then the /0s
  route_del(.vrf(5), .pfx(v6_host), .len(128), .fam(V6));
  wait_commands();
  expect_route(5, V6, v6_host, 1, 20'h00060, 0);
  route_del(.vrf(5), .pfx('0), .len(0), .fam(V6));
  route_del(.vrf(5), .pfx('0), .len(0));
  wait_commands();
  expect_route(5, V6, v6_host, 0, 0, 0);
  expect_route(5, V4, v4(10, 0, 0, 1), 1, 20'h00532, 32);
  expect_route(5, V4, v4(10, 0, 0, 2), 0, 0, 0);

  // A deep prefix alone under a chain collapses on delete
  route_add(.vrf(6), .pfx(v4(192, 0, 0, 0)), .len(8), .nh(20'h00608));
  route_add(.vrf(6), .pfx(v4(192, 168, 77, 5)), .len(32), .nh(20'h00632));
  wait_commands();
  expect_route(6, V4, v4(192, 168, 77, 5), 1, 20'h00632, 32);
  route_del(.vrf(6), .pfx(v4(192, 168, 77, 5)), .len(32));
  wait_commands();
  expect_route(6, V4, v4(192, 168, 77, 5), 1, 20'h00608, 8);
  expect_route(6, V4, v4(192, 168, 77, 4), 1, 20'h00608, 8);

  // Regrow the chain with siblings, then collapse it from the bottom
  route_add(.vrf(6), .pfx(v4(192, 168, 77, 5)), .len(32), .nh(20'h00732));
  route_add(.vrf(6), .pfx(v4(192, 168, 77, 0)), .len(28), .nh(20'h00728));
  route_add(.vrf(6), .pfx(v4(192, 168, 64, 0)), .len(20), .nh(20'h00720));
  wait_commands();
  expect_route(6, V4, v4(192, 168, 77, 5), 1, 20'h00732, 32);
  route_del(.vrf(6), .pfx(v4(192, 168, 77, 5)), .len(32));
  route_del(.vrf(6), .pfx(v4(192, 168, 77, 0)), .len(28));
  wait_commands();
  expect_route(6, V4, v4(192, 168, 77, 5), 1, 20'h00720, 20);
  route_del(.vrf(6), .pfx(v4(192, 168, 64, 0)), .len(20));
  wait_commands();
  expect_route(6, V4, v4(192, 168, 77, 5), 1, 20'h00608, 8);

  // IPv6 /64 alone under a /16, deleted
  route_add(.vrf(6), .pfx(128'h2001 << 112), .len(16), .nh(20'h00616), .fam(V6));
  route_add(.vrf(6), .pfx(v6_host), .len(64), .nh(20'h00664), .fam(V6));
  wait_commands();
  route_del(.vrf(6), .pfx(v6_host), .len(64), .fam(V6));
  wait_commands();
  expect_route(6, V6, v6_host, 1, 20'h00616, 16);

  // Same path deleted and re-added back to back
  brl_tb.u_cmd.gap_max = 0;
  repeat (8) begin
    route_add(.vrf(6), .pfx(v4(192, 168, 77, 5)), .len(32), .nh(20'h00832));
    route_del(.vrf(6), .pfx(v4(192, 168, 77, 5)), .len(32));
  end
  wait_commands();
  expect_route(6, V4, v4(192, 168, 77, 5), 1, 20'h00608, 8);
  stream_stop = 1'b1;
endtask

static task automatic test_route_grow_race();
  int order[$];

  start();
  brl_tb.u_lookup.load_percent = 100;
  route_add(.vrf(9), .pfx(v4(10, 9, 0, 0)), .len(16), .nh(20'h00916));
  wait_commands();
  route_probes.delete();
  route_probe_len.delete();
  add_route_probe(9, V4, v4(10, 9, 0, 0), 16);
  add_route_probe(9, V4, v4(10, 9, 0, 0), 20);
  add_route_probe(9, V4, v4(10, 9, 0, 0), 24);
  fork
    lookup_stream();
  join_none

  // Siblings /24 under one level-4 node, grown then shrunk
  for (int i = 0; i < 16; i++) begin
    route_add(.vrf(9), .pfx(v4(10, 9, 8'(i), 0)), .len(24), .nh(20'h09000 + 20'(i)));
    route_probes.delete(route_probes.size() - 1);
    route_probe_len.delete(route_probe_len.size() - 1);
  end
  wait_commands();
  for (int i = 0; i < 16; i++) order.push_back(i);
  order.shuffle();
  for (int i = 0; i < 16; i++) route_del(.vrf(9), .pfx(v4(10, 9, 8'(order[i]), 0)), .len(24));
  wait_commands();

  // Results slots of one node grow and shrink too
  for (int i = 0; i < 16; i++)
    route_add(.vrf(9), .pfx(v4(10, 9, 8'(i << 4), 0)), .len(20), .nh(20'h0A000 + 20'(i)));
  for (int i = 0; i < 16; i++)
    route_add(.vrf(9), .pfx(v4(10, 9, 8'(i << 4), 0)), .len(24), .nh(20'h0B000 + 20'(i)));
  wait_commands();
  for (int i = 0; i < 16; i++) begin
    route_del(.vrf(9), .pfx(v4(10, 9, 8'(order[i] << 4), 0)), .len(20));
    route_del(.vrf(9), .pfx(v4(10, 9, 8'(order[i] << 4), 0)), .len(24));
  end
  wait_commands();
  expect_route(9, V4, v4(10, 9, 3, 3), 1, 20'h00916, 16);
  stream_stop = 1'b1;
endtask

static task automatic test_v4_v6_host_alias();
  start();
  route_add(.vrf(12), .pfx(v4(10, 1, 0, 0)), .len(16), .nh(20'h00042));
  route_add(.vrf(12), .pfx(128'h0A01_0203 << 96), .len(128), .nh(20'h00077), .fam(V6));
  wait_commands();
  expect_route(12, V4, v4(10, 1, 2, 3), 1, 20'h00042, 16);
  expect_route(12, V4, {96'h0, 32'h0A01_0203}, 1, 20'h00042, 16);
  expect_route(12, V6, 128'h0A01_0203 << 96, 1, 20'h00077, 128);
  expect_route(12, V6, 128'h0A01_0000 << 96, 0, 0, 0);
  expect_route(12, V6, 128'h0A01_0203, 0, 0, 0);
endtask

// Random adds and deletes with about half of the adds later removed
static task automatic test_route_random();
  int commands;
  acl_key_t added[$];
  int added_len[$];

  start();
  commands = LARGE_BUILD ? 1000 : 2000;
  void'($value$plusargs("COMMANDS=%d", commands));
  brl_tb.u_lookup.load_percent = 90;
  brl_tb.u_lookup.res_ready_percent = 80;
  brl_tb.u_cmd.gap_max = 2;
  fork
    lookup_stream();
  join_none

  for (int i = 0; i < commands; i++) begin
    int pick;
    pick = $urandom_range(99);
    if (pick < 60 || added.size() == 0) begin
      acl_key_t key;
      int len;
      key = '0;
      key.vrf = ($urandom_range(9) == 0) ? 12'(NUM_VRF - 1) : 12'($urandom_range(7));
      key.fam = ($urandom_range(2) == 0);
      len = realistic_len(key.fam);
      key.dst = key.fam ? {16'h2001, 16'($urandom_range(15)), $urandom(), $urandom(), $urandom()} :
          {96'b0, 8'($urandom_range(10, 13)), 24'($urandom())};
      route_add(.vrf(key.vrf), .pfx(key.dst), .len(len), .nh(20'($urandom())), .fam(key.fam));
      added.push_back(key);
      added_len.push_back(len);
    end else if (pick < 90) begin
      int index;
      index = $urandom_range(added.size() - 1);
      route_del(.vrf(added[index].vrf), .pfx(added[index].dst), .len(added_len[index]),
                .fam(added[index].fam));
      added.delete(index);
      added_len.delete(index);
    end else begin
      int index;
      index = $urandom_range(added.size() - 1);
      route_add(.vrf(added[index].vrf), .pfx(added[index].dst), .len(added_len[index]),
                .nh(20'($urandom())), .fam(added[index].fam));
    end
  end
  wait_commands();
  stream_stop = 1'b1;
endtask

// Route command cost on a loaded table, large build
static task automatic test_perf_route();
  int prefixes;
  int measured;
  longint start_cycle;
  longint clocks;
  int count;
  acl_key_t added[$];
  int added_len[$];

  start();
  prefixes = 100_000;
  measured = 2000;
  void'($value$plusargs("PREFIXES=%d", prefixes));
  void'($value$plusargs("MEASURED=%d", measured));
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 90;
  brl_tb.u_lookup.res_ready_percent = 100;
  fork
    lookup_stream();
  join_none

  // Load with a realistic mix, four IPv4 prefixes to one IPv6
  for (int i = 0; i < prefixes + measured; i++) begin
    acl_key_t key;
    int len;
    if (i == prefixes) begin
      wait_commands();
      start_cycle = brl_tb.u_sb.cycle;
      clocks = brl_tb.u_sb.route_cmd_clocks;
      count = brl_tb.u_sb.route_cmd_count;
    end
    key = '0;
    key.vrf = 12'($urandom_range(15));
    key.fam = ($urandom_range(4) == 0);
    len = realistic_len(key.fam);
    key.dst = random_addr();
    if ($urandom_range(1) == 0 && i > prefixes && added.size() != 0) begin
      int index;
      index = $urandom_range(added.size() - 1);
      route_del(.vrf(added[index].vrf), .pfx(added[index].dst), .len(added_len[index]),
                .fam(added[index].fam));
      added.delete(index);
      added_len.delete(index);
    end else begin
      route_add(.vrf(key.vrf), .pfx(key.dst), .len(len), .nh(20'($urandom())), .fam(key.fam));
      added.push_back(key);
      added_len.push_back(len);
    end
  end
  wait_commands();
  stream_stop = 1'b1;

  begin
    real interval;
    real latency;
    interval = real'(brl_tb.u_sb.cycle - start_cycle) / measured;
    latency  = real'(brl_tb.u_sb.route_cmd_clocks - clocks) / (brl_tb.u_sb.route_cmd_count - count);
    $display("perf_route: %0d prefixes loaded, %0d commands measured", prefixes, measured);
    $display("perf_route: mean completion interval %.1f clocks, mean latency %.1f clocks",
             interval, latency);
    if (interval > 400.0) fail($sformatf("route command interval %.1f over 400 clocks", interval));
  end
endtask

// Every prefix of one IPv4 level-1 node and one IPv6 level-15 node, which
// fills a 30-slot result array, and 16 children under one node of each family,
// added and deleted in random order under full lookup load
static task automatic test_route_full_node();
  bit [127:0] v6_base;
  bit [127:0] v6_parent;
  int order[$];
  int prefixes;

  start();
  brl_tb.u_lookup.load_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 90;
  v6_base = 128'h2001_0db8_4444_5550_0000_0000_0000_0000;
  v6_parent = 128'h2001_0db8_4444_6600_0000_0000_0000_0000;
  prefixes = 0;
  for (int depth = 1; depth <= 4; depth++) prefixes += 1 << depth;
  fork
    lookup_stream();
  join_none

  for (int pass = 0; pass < 2; pass++) begin
    // Full result arrays
    order.delete();
    for (int i = 0; i < prefixes; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      int depth;
      int value;
      depth = 1;
      value = order[i];
      while (value >= (1 << depth)) begin
        value -= 1 << depth;
        depth++;
      end
      route_add(.vrf(20), .pfx(v4(8'hA0 | 8'(value << (4 - depth)), 0, 0, 0)), .len(4 + depth),
                .nh(20'h20000 + 20'(order[i])));
      route_add(.vrf(20), .pfx(v6_base | (128'(value) << (68 - depth))), .len(60 + depth),
                .nh(20'h60000 + 20'(order[i])), .fam(V6));
    end

    // Full child arrays
    for (int nibble = 0; nibble < 16; nibble++) begin
      route_add(.vrf(20), .pfx(v4(8'(nibble << 4) | 8'h5, 8'h30, 0, 0)), .len(12),
                .nh(20'h21000 + 20'(nibble)));
      route_add(.vrf(20), .pfx(v6_parent | (128'(nibble) << 68)), .len(64),
                .nh(20'h61000 + 20'(nibble)), .fam(V6));
    end
    wait_commands();
    expect_route(20, V4, v4(8'hA5, 8'h31, 2, 3), 1, 20'h2100A, 12);
    expect_route(20, V6, v6_parent | (128'h7 << 68) | 128'h5, 1, 20'h61007, 64);

    order.shuffle();
    foreach (order[i]) begin
      int depth;
      int value;
      depth = 1;
      value = order[i];
      while (value >= (1 << depth)) begin
        value -= 1 << depth;
        depth++;
      end
      route_del(.vrf(20), .pfx(v4(8'hA0 | 8'(value << (4 - depth)), 0, 0, 0)), .len(4 + depth));
      route_del(.vrf(20), .pfx(v6_base | (128'(value) << (68 - depth))), .len(60 + depth),
                .fam(V6));
    end
    for (int nibble = 15; nibble >= 0; nibble--) begin
      route_del(.vrf(20), .pfx(v4(8'(nibble << 4) | 8'h5, 8'h30, 0, 0)), .len(12));
      route_del(.vrf(20), .pfx(v6_parent | (128'(nibble) << 68)), .len(64), .fam(V6));
    end
    wait_commands();
    expect_route(20, V4, v4(8'hA5, 1, 2, 3), 0, 0, 0);
    expect_route(20, V6, v6_base, 0, 0, 0);
  end
  stream_stop = 1'b1;
endtask
