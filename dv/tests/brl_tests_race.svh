// Tests where table updates meet lookups of the same entries

static acl_key_t race_keys[$];
static bit race_stop;
static int race_posted;

// Aiming state, one echelon row per pivot bit
static bit [31:0] aim_move[32];
static bit [127:0] aim_bits[32];
static bit aim_used[32];

// Lookups of race_keys in rotation, one offered every clock until race_stop
static task automatic race_stream();
  int index;
  index = 0;
  while (!race_stop) begin
    if (race_keys.size() == 0 || brl_tb.u_lookup.pending.size() >= 2) begin
      @(posedge brl_tb.clk);
      continue;
    end
    void'(brl_tb.u_lookup.post(race_keys[index%race_keys.size()]));
    index++;
    race_posted++;
  end
endtask

static task automatic race_start();
  race_stop = 1'b0;
  fork
    race_stream();
  join_none
endtask

static task automatic race_end();
  race_stop = 1'b1;
  drain();
endtask

// Every race test checks the visibility order as well as the model
static task automatic race_setup();
  start();
  brl_tb.u_sb.order_check = 1'b1;
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 100;
  race_keys.delete();
  race_posted = 0;
  read_bank_sizes();
endtask

static function automatic acl_key_t route_key_of(bit [11:0] vrf, bit fam, bit [127:0] dst);
  acl_key_t key;
  key = '0;
  key.vrf = vrf;
  key.fam = fam;
  key.dst = dst;
  key.src = random_addr();
  key.sport = 16'($urandom());
  key.dport = 16'($urandom());
  key.proto = 8'($urandom());
  return key;
endfunction

static task automatic idle(input int clocks);
  repeat (clocks) @(posedge brl_tb.clk);
endtask

// Status of the last command sent, once it has completed
static task automatic last_status(output bit [3:0] status);
  int seq;
  seq = last_seq();
  while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
  status = brl_tb.u_sb.status_of_seq[seq];
endtask

static task automatic race_summary(input string name);
  $display("%s: %0d lookups offered, %0d commands, %0d table full, %0d order errors", name,
           race_posted, brl_tb.u_sb.completed_seq, brl_tb.u_sb.full_count,
           brl_tb.u_sb.order_violations);
endtask

// Key aiming
// Both bucket hashes are affine over GF(2), so flipping a set of key bits moves the bucket
// pair by the XOR of what each bit does alone. We keep an echelon basis of those moves and
// solve for the bits that take a random key to the pair we want. The hash functions come
// from the RTL package and only steer the stimulus.
static function automatic void aim_clear();
  foreach (aim_used[p]) aim_used[p] = 1'b0;
endfunction

static function automatic void aim_column(bit [31:0] move, bit [127:0] bits);
  for (int p = 31; p >= 0; p--) begin
    if (!move[p]) continue;
    if (!aim_used[p]) begin
      aim_used[p] = 1'b1;
      aim_move[p] = move;
      aim_bits[p] = bits;
      return;
    end
    move ^= aim_move[p];
    bits ^= aim_bits[p];
  end
endfunction

static function automatic bit aim_solve(bit [31:0] move, output bit [127:0] bits);
  bits = '0;
  for (int p = 31; p >= 0; p--) begin
    if (!move[p]) continue;
    if (!aim_used[p]) return 1'b0;
    move ^= aim_move[p];
    bits ^= aim_bits[p];
  end
  return 1'b1;
endfunction

// Host buckets of both ways, way 1 in the upper half
static function automatic bit [31:0] host_pair(bit [11:0] vrf, bit [127:0] addr);
  bit [31:0] pair;
  pair = '0;
  pair[15:0] = 16'(brl_pkg::host_hash(vrf, addr, 1'b0));
  pair[31:16] = 16'(brl_pkg::host_hash(vrf, addr, 1'b1));
  return pair;
endfunction

// Host addresses are aimed through the interface bits of their /64 only
static function automatic void host_aim_setup(bit [11:0] vrf, bit [127:0] base);
  bit [31:0] home;
  aim_clear();
  home = host_pair(vrf, base);
  for (int i = 0; i < 64; i++)
  aim_column(host_pair(vrf, base ^ (128'h1 << i)) ^ home, 128'h1 << i);
endfunction

static function automatic bit [127:0] host_aimed(bit [11:0] vrf, bit [127:0] net, bit [31:0] pair);
  bit [127:0] addr;
  bit [127:0] bits;
  addr = {net[127:64], $urandom(), $urandom()};
  if (!aim_solve(host_pair(vrf, addr) ^ pair, bits)) begin
    fail($sformatf("host bucket pair 0x%08h is out of reach", pair));
    return addr;
  end
  addr ^= bits;
  if (host_pair(vrf, addr) != pair) fail("host aiming missed its bucket pair");
  return addr;
endfunction

// ACL keys are aimed through the low 16 bits of each address and both ports
static function automatic acl_key_t acl_flip(acl_key_t key, bit [127:0] bits);
  key.src[15:0] ^= bits[15:0];
  key.dst[15:0] ^= bits[31:16];
  key.sport ^= bits[47:32];
  key.dport ^= bits[63:48];
  return key;
endfunction

static function automatic bit [31:0] acl_pair(acl_key_t key, acl_mask_t mask);
  brl_pkg::acl_key_t hashed;
  brl_pkg::acl_mask_t design_mask;
  bit [31:0] pair;
  key.src = norm_addr(key.fam, key.src);
  key.dst = norm_addr(key.fam, key.dst);
  design_mask = brl_pkg::acl_mask_t'(mask);
  hashed = brl_pkg::acl_apply_mask(brl_pkg::acl_key_t'(key), design_mask);
  pair = '0;
  pair[15:0] = 16'(brl_pkg::acl_hash(hashed, 1'b0));
  pair[31:16] = 16'(brl_pkg::acl_hash(hashed, 1'b1));
  return pair;
endfunction

static function automatic void acl_aim_setup(acl_key_t base, acl_mask_t mask);
  bit [31:0] home;
  aim_clear();
  home = acl_pair(base, mask);
  for (int i = 0; i < 64; i++)
  aim_column(acl_pair(acl_flip(base, 128'h1 << i), mask) ^ home, 128'h1 << i);
endfunction

static function automatic acl_key_t acl_aimed(acl_key_t base, acl_mask_t mask, bit [31:0] pair);
  acl_key_t key;
  bit [127:0] bits;
  key = acl_flip(base, {64'b0, $urandom(), $urandom()});
  if (!aim_solve(acl_pair(key, mask) ^ pair, bits)) begin
    fail($sformatf("ACL bucket pair 0x%08h is out of reach", pair));
    return key;
  end
  key = acl_flip(key, bits);
  if (acl_pair(key, mask) != pair) fail("ACL aiming missed its bucket pair");
  return key;
endfunction

// Four bucket pairs over two buckets of each way
static function automatic void pick_pairs(int buckets, output bit [31:0] pairs[4]);
  int way0[2];
  int way1[2];
  way0[0] = $urandom_range(buckets - 1);
  way0[1] = (way0[0] + 1 + $urandom_range(buckets - 2)) % buckets;
  way1[0] = $urandom_range(buckets - 1);
  way1[1] = (way1[0] + 1 + $urandom_range(buckets - 2)) % buckets;
  for (int i = 0; i < 4; i++) pairs[i] = {16'(way1[i/2]), 16'(way0[i%2])};
endfunction

// Same prefix added, deleted and added again while it is looked up every few clocks
static task automatic test_race_route_flap();
  bit [127:0] v6_net;
  int rounds;

  race_setup();
  rounds = 10;
  void'($value$plusargs("ROUNDS=%d", rounds));
  v6_net = 128'h2001_0db8_0001_0002 << 64;

  // Covering routes that stay
  route_add(.vrf(3), .pfx(v4(0, 0, 0, 0)), .len(0), .nh(20'h30000));
  route_add(.vrf(3), .pfx(v4(10, 20, 0, 0)), .len(16), .nh(20'h30016));
  route_add(.vrf(3), .pfx('0), .len(0), .nh(20'h36000), .fam(V6));
  route_add(.vrf(3), .pfx(128'h2001_0db8 << 96), .len(32), .nh(20'h36032), .fam(V6));
  wait_commands();

  race_keys.push_back(route_key_of(3, V4, v4(10, 20, 30, 40)));
  race_keys.push_back(route_key_of(3, V4, v4(10, 20, 30, 41)));
  race_keys.push_back(route_key_of(3, V4, v4(10, 20, 31, 7)));
  race_keys.push_back(route_key_of(3, V4, v4(10, 99, 1, 2)));
  race_keys.push_back(route_key_of(3, V4, v4(11, 0, 0, 1)));
  race_keys.push_back(route_key_of(3, V6, v6_net | 128'h5));
  race_keys.push_back(route_key_of(3, V6, v6_net ^ (128'h1 << 64)));
  race_keys.push_back(route_key_of(4, V4, v4(10, 20, 30, 40)));
  race_keys.push_back(route_key_of(10, V4, v4(10, 7, 7, 7)));
  race_keys.push_back(route_key_of(10, V4, v4(12, 7, 7, 7)));
  race_start();

  for (int round = 0; round < rounds; round++) begin
    bit [19:0] nh;
    nh = 20'(round << 8);
    if (round % 2 == 1) begin
      brl_tb.u_cmd.gap_max = 40;
      brl_tb.u_lookup.res_ready_percent = 70;
    end else begin
      brl_tb.u_cmd.gap_max = 0;
      brl_tb.u_lookup.res_ready_percent = 100;
    end

    // A /32 under a /24 that comes and goes around it
    route_add(.vrf(3), .pfx(v4(10, 20, 30, 40)), .len(32), .nh(nh | 20'h01));
    route_add(.vrf(3), .pfx(v4(10, 20, 30, 0)), .len(24), .nh(nh | 20'h02));
    route_del(.vrf(3), .pfx(v4(10, 20, 30, 40)), .len(32));
    route_add(.vrf(3), .pfx(v4(10, 20, 30, 40)), .len(32), .nh(nh | 20'h03));
    route_add(.vrf(3), .pfx(v4(10, 20, 30, 40)), .len(32), .nh(nh | 20'h04));
    route_del(.vrf(3), .pfx(v4(10, 20, 30, 0)), .len(24));
    route_del(.vrf(3), .pfx(v4(10, 20, 30, 40)), .len(32));
    route_del(.vrf(3), .pfx(v4(10, 20, 30, 40)), .len(32));

    // A /16 alone under its level-1 node, so that every delete collapses two levels
    route_add(.vrf(3), .pfx(v4(10, 99, 0, 0)), .len(16), .nh(nh | 20'h05));
    route_del(.vrf(3), .pfx(v4(10, 99, 0, 0)), .len(16));
    route_add(.vrf(3), .pfx(v4(10, 99, 0, 0)), .len(16), .nh(nh | 20'h06));
    route_del(.vrf(3), .pfx(v4(10, 99, 0, 0)), .len(16));

    // IPv6 /64 under the /32, then the IPv4 /0
    route_add(.vrf(3), .pfx(v6_net), .len(64), .nh(nh | 20'h07), .fam(V6));
    route_del(.vrf(3), .pfx(v6_net), .len(64), .fam(V6));
    route_add(.vrf(3), .pfx(v6_net), .len(64), .nh(nh | 20'h08), .fam(V6));
    route_del(.vrf(3), .pfx(v6_net), .len(64), .fam(V6));
    route_del(.vrf(3), .pfx(v4(0, 0, 0, 0)), .len(0));
    route_add(.vrf(3), .pfx(v4(0, 0, 0, 0)), .len(0), .nh(nh | 20'h09));

    // VRF 10 holds a /0 and one /8, so both live in or under its root entry
    route_add(.vrf(10), .pfx(v4(10, 0, 0, 0)), .len(8), .nh(nh | 20'h0A));
    route_add(.vrf(10), .pfx(v4(0, 0, 0, 0)), .len(0), .nh(nh));
    route_del(.vrf(10), .pfx(v4(10, 0, 0, 0)), .len(8));
    route_add(.vrf(10), .pfx(v4(10, 0, 0, 0)), .len(8), .nh(nh | 20'h0C));
    route_del(.vrf(10), .pfx(v4(0, 0, 0, 0)), .len(0));
    route_del(.vrf(10), .pfx(v4(10, 0, 0, 0)), .len(8));
  end
  wait_commands();
  race_end();
  check_route_counts();
  check_bank_words("race_route_flap");
  race_summary("race_route_flap");
endtask

// Deletes that collapse nodes, each followed at once by adds of the same shape elsewhere, so
// that the freed arrays are taken again as soon as their quarantine ends
static task automatic test_race_route_collapse();
  bit [127:0] v6_deep;
  int rounds;

  race_setup();
  rounds = 12;
  void'($value$plusargs("ROUNDS=%d", rounds));
  v6_deep = 128'h2001_0db8_aaaa_bbbb_0000_0000_0000_0001;

  route_add(.vrf(4), .pfx(v4(172, 0, 0, 0)), .len(8), .nh(20'h40008));
  route_add(.vrf(4), .pfx(128'h2001 << 112), .len(16), .nh(20'h46016), .fam(V6));
  wait_commands();

  race_keys.push_back(route_key_of(4, V4, v4(172, 16, 5, 9)));
  race_keys.push_back(route_key_of(5, V4, v4(172, 16, 5, 9)));
  race_keys.push_back(route_key_of(4, V4, v4(172, 16, 5, 25)));
  race_keys.push_back(route_key_of(4, V4, v4(172, 16, 5, 41)));
  race_keys.push_back(route_key_of(4, V6, v6_deep));
  race_keys.push_back(route_key_of(5, V6, v6_deep));
  race_keys.push_back(route_key_of(4, V6, v6_deep ^ 128'h1_0000));
  race_start();

  for (int round = 0; round < rounds; round++) begin
    bit [19:0] nh;
    nh = 20'(round << 8);
    brl_tb.u_lookup.res_ready_percent = (round % 3 == 2) ? 60 : 100;

    // Deep chains in VRF 4
    route_add(.vrf(4), .pfx(v4(172, 16, 5, 9)), .len(32), .nh(nh | 20'h11));
    route_add(.vrf(4), .pfx(v6_deep), .len(64), .nh(nh | 20'h12), .fam(V6));
    idle($urandom_range(80));

    // Collapse, and the same shape in VRF 5 straight behind
    route_del(.vrf(4), .pfx(v4(172, 16, 5, 9)), .len(32));
    route_add(.vrf(5), .pfx(v4(172, 16, 5, 9)), .len(32), .nh(nh | 20'h13));
    route_del(.vrf(4), .pfx(v6_deep), .len(64), .fam(V6));
    route_add(.vrf(5), .pfx(v6_deep), .len(64), .nh(nh | 20'h14), .fam(V6));
    idle($urandom_range(3) * 12);

    // Two children of one level-6 node, one removed and another added, so that the child
    // array shrinks and grows while both siblings are looked up
    route_add(.vrf(4), .pfx(v4(172, 16, 5, 9)), .len(32), .nh(nh | 20'h15));
    route_add(.vrf(4), .pfx(v4(172, 16, 5, 25)), .len(32), .nh(nh | 20'h16));
    route_del(.vrf(4), .pfx(v4(172, 16, 5, 9)), .len(32));
    route_add(.vrf(4), .pfx(v4(172, 16, 5, 41)), .len(32), .nh(nh | 20'h17));
    route_del(.vrf(4), .pfx(v4(172, 16, 5, 25)), .len(32));
    route_del(.vrf(4), .pfx(v4(172, 16, 5, 41)), .len(32));

    // VRF 5 emptied again
    route_del(.vrf(5), .pfx(v4(172, 16, 5, 9)), .len(32));
    route_del(.vrf(5), .pfx(v6_deep), .len(64), .fam(V6));
  end
  wait_commands();
  race_end();
  check_route_counts();
  check_bank_words("race_route_collapse");
  race_summary("race_route_collapse");
endtask

// A /64 trie route and a /128 host route of one address, added and deleted in every order
static task automatic test_race_host_trie();
  bit [127:0] host;
  bit [127:0] net;
  int orders[6][4];

  race_setup();
  host = 128'h2001_0db8_cafe_0001_0000_0000_0000_0099;
  net = host & addr_mask(64);

  // Steps: 0 add /64, 1 add /128, 2 delete /64, 3 delete /128
  orders = '{
      '{0, 1, 2, 3},
      '{0, 1, 3, 2},
      '{1, 0, 2, 3},
      '{1, 0, 3, 2},
      '{0, 2, 1, 3},
      '{1, 3, 0, 2}
  };

  race_keys.push_back(route_key_of(6, V6, host));
  race_keys.push_back(route_key_of(6, V6, host ^ 128'h1));
  race_keys.push_back(route_key_of(6, V6, host ^ (128'h1 << 64)));
  race_keys.push_back(route_key_of(7, V6, host));
  race_keys.push_back(route_key_of(6, V4, {96'b0, host[127:96]}));
  race_keys.push_back(route_key_of(6, V4, v4(10, 1, 2, 3)));
  race_keys.push_back(route_key_of(6, V6, 128'h0A01_0203 << 96));
  race_start();

  for (int pass = 0; pass < 4; pass++) begin
    brl_tb.u_cmd.gap_max = (pass == 1) ? 50 : 0;
    if (pass == 2) route_add(.vrf(6), .pfx('0), .len(0), .nh(20'h60000), .fam(V6));
    if (pass == 3) route_add(.vrf(6), .pfx(host), .len(48), .nh(20'h60048), .fam(V6));
    // A host route whose address an IPv4 lookup normalizes to, beside an IPv4 /16
    route_add(.vrf(6), .pfx(128'h0A01_0203 << 96), .len(128), .nh(20'h61128), .fam(V6));
    route_add(.vrf(6), .pfx(v4(10, 1, 0, 0)), .len(16), .nh(20'h61016));
    route_del(.vrf(6), .pfx(128'h0A01_0203 << 96), .len(128), .fam(V6));
    route_del(.vrf(6), .pfx(v4(10, 1, 0, 0)), .len(16));
    foreach (orders[o]) begin
      bit [19:0] nh;
      nh = 20'((pass << 12) | (o << 4));
      foreach (orders[o][s]) begin
        case (orders[o][s])
          0: route_add(.vrf(6), .pfx(net), .len(64), .nh(nh | 20'h1), .fam(V6));
          1: route_add(.vrf(6), .pfx(host), .len(128), .nh(nh | 20'h2), .fam(V6));
          2: route_del(.vrf(6), .pfx(net), .len(64), .fam(V6));
          default: route_del(.vrf(6), .pfx(host), .len(128), .fam(V6));
        endcase
      end
    end
  end
  wait_commands();
  race_end();
  check_route_counts();
  check_bank_words("race_host_trie");
  race_summary("race_host_trie");
endtask

// IPv6 host routes aimed at two buckets of each way, so that adds must move routes while
// every one of them is looked up in turn
static task automatic test_race_host_moves();
  bit [127:0] net;
  bit [127:0] hosts[$];
  bit present[$];
  bit [31:0] pairs[4];
  int count;
  int rounds;
  int full_before;
  bit [3:0] status;

  race_setup();
  brl_tb.u_sb.full_allowed = 1'b1;
  count = 4 * HOST_BUCKET_ENTRIES + 6;
  rounds = 60;
  void'($value$plusargs("ROUNDS=%d", rounds));
  net = 128'h2001_0db8_0077_0001 << 64;

  host_aim_setup(9, net);
  pick_pairs(HOST_BUCKETS, pairs);
  for (int i = 0; i < count; i++) begin
    hosts.push_back(host_aimed(9, net, pairs[i%4]));
    present.push_back(1'b0);
    race_keys.push_back(route_key_of(9, V6, hosts[i]));
  end
  race_keys.push_back(route_key_of(9, V6, net | 128'hABC));
  race_keys.push_back(route_key_of(8, V6, hosts[0]));
  race_start();

  // The /64 first, then hosts until the four buckets refuse one
  route_add(.vrf(9), .pfx(net), .len(64), .nh(20'h90064), .fam(V6));
  full_before = brl_tb.u_sb.full_count;
  for (int i = 0; i < count; i++) begin
    route_add(.vrf(9), .pfx(hosts[i]), .len(128), .nh(20'h91000 + 20'(i)), .fam(V6));
    last_status(status);
    present[i] = (status == ST_OK);
  end
  begin
    int held;
    held = 0;
    foreach (present[i]) held += present[i];
    $display("race_host_moves: %0d of %0d aimed host routes held, %0d slots in the four buckets",
             held, count, 4 * HOST_BUCKET_ENTRIES);
    if (brl_tb.u_sb.full_count == full_before)
      fail("no table full, so the aimed routes did not share their buckets");
  end

  // One host out and another in, back to back, with the /64 flapping now and then
  for (int round = 0; round < rounds; round++) begin
    int out;
    int in;
    do begin
      out = $urandom_range(count - 1);
      draw_check("race_host_moves");
    end while (!present[out]);
    do begin
      in = $urandom_range(count - 1);
      draw_check("race_host_moves");
    end while (present[in]);
    route_del(.vrf(9), .pfx(hosts[out]), .len(128), .fam(V6));
    present[out] = 1'b0;
    route_add(.vrf(9), .pfx(hosts[in]), .len(128), .nh(20'h92000 + 20'(round)), .fam(V6));
    if (round % 8 == 3) route_del(.vrf(9), .pfx(net), .len(64), .fam(V6));
    if (round % 8 == 5) route_add(.vrf(9), .pfx(net), .len(64), .nh(20'h90064), .fam(V6));
    last_status(status);
    present[in] = (status == ST_OK);
    if (round % 4 == 0) begin
      int again;
      do begin
        again = $urandom_range(count - 1);
        draw_check("race_host_moves");
      end while (present[again]);
      route_add(.vrf(9), .pfx(hosts[again]), .len(128), .nh(20'h93000 + 20'(round)), .fam(V6));
      last_status(status);
      present[again] = (status == ST_OK);
    end
  end
  wait_commands();
  race_end();
  check_route_counts();
  check_bank_words("race_host_moves");
  race_summary("race_host_moves");
endtask

// Index of a random key that the staged version does not hold
static function automatic int pick_absent(bit live[$]);
  int index;
  do begin
    index = $urandom_range(live.size() - 1);
    draw_check("pick_absent");
  end while (live[index]);
  return index;
endfunction

static function automatic int held_count(bit live[$]);
  int held;
  held = 0;
  foreach (live[i]) held += live[i];
  return held;
endfunction

// Stage add with a commit straight behind it; the add's status once both are sent
static task automatic acl_add_commit(input int tuple, input acl_key_t key, input acl_mask_t mask,
                                     input bit [15:0] prio, input bit [15:0] rule,
                                     input bit [3:0] action, output bit [3:0] status);
  int seq;
  acl_stage(.tuple(tuple), .key(key), .mask(mask), .prio(prio), .rule(rule), .action(action));
  seq = last_seq();
  acl_commit();
  while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
  status = brl_tb.u_sb.status_of_seq[seq];
endtask

// Rules aimed at two buckets of each way of one tuple, so that adds displace each other into
// the stash and on to table full, with stash residents and displaced rules staged for delete
static task automatic test_race_acl_stash();
  race_setup();
  brl_tb.u_sb.full_allowed = 1'b1;
  stash_scenario(2, make_mask(1, 32, 32, 16, 16, 1, 0),
                 make_key(3, V4, v4(10, 1, 0, 0), v4(192, 168, 0, 0), 0, 0, 6, 0), 16'h0200);
  race_end();
  stash_scenario(NUM_TUPLES - 1, make_mask(0, 128, 64, 16, 0, 1, 1),
                 make_key(0, V6, 128'h2001_0db8_0005 << 80, 128'hfd00_0001 << 96, 0, 53, 17, 46),
                 16'h0600);
  race_end();
  check_acl_counts();
  race_summary("race_acl_stash");
endtask

static task automatic stash_scenario(input int tuple, input acl_mask_t mask, input acl_key_t base,
                                     input bit [15:0] first_rule);
  acl_key_t keys[$];
  bit live[$];
  int taken[$];
  bit [31:0] pairs[4];
  int count;
  int full_before;
  bit [15:0] rule_index;
  bit [3:0] status;

  race_keys.delete();
  count = 4 * ACL_BUCKET_ENTRIES + ACL_STASH_ENTRIES + 8;
  acl_aim_setup(base, mask);
  pick_pairs(ACL_BUCKETS, pairs);
  for (int i = 0; i < count; i++) begin
    keys.push_back(acl_aimed(base, mask, pairs[i%4]));
    live.push_back(1'b0);
    race_keys.push_back(keys[i]);
  end
  begin
    acl_key_t other;
    other = base;
    other.proto = base.proto + 1;
    race_keys.push_back(other);
  end
  race_start();
  rule_index = first_rule;

  // Fill with a commit behind every add
  full_before = brl_tb.u_sb.full_count;
  for (int i = 0; i < count; i++) begin
    acl_add_commit(tuple, keys[i], mask, 16'($urandom()), rule_index++, 4'(i), status);
    live[i] = (status == ST_OK);
    if (live[i]) taken.push_back(i);
  end
  $display("race_acl_stash: tuple %0d holds %0d of %0d aimed rules in %0d slots and %0d stash",
           tuple, taken.size(), count, 4 * ACL_BUCKET_ENTRIES, ACL_STASH_ENTRIES);
  if (brl_tb.u_sb.full_count == full_before)
    fail("no table full, so the aimed rules did not share their buckets");

  // The last four taken sit in the stash unless the buckets had room. They are staged for
  // delete and must keep matching until the commit, while an add finds no room.
  for (int j = 0; j < 4 && taken.size() != 0; j++) begin
    int index;
    index = taken.pop_back();
    acl_stage_del(.tuple(tuple), .key(keys[index]), .mask(mask));
    live[index] = 1'b0;
  end
  begin
    int index;
    index = pick_absent(live);
    acl_stage(.tuple(tuple), .key(keys[index]), .mask(mask), .prio(16'h0100), .rule(rule_index++),
              .action(4'h1));
    last_status(status);
    if (status == ST_OK) begin
      live[index] = 1'b1;
      taken.push_back(index);
    end
  end
  idle(300);
  acl_commit();
  acl_commit();

  // New rules into the freed stash entries
  for (int j = 0; j < 4; j++) begin
    int index;
    index = pick_absent(live);
    acl_add_commit(tuple, keys[index], mask, 16'($urandom()), rule_index++, 4'(j), status);
    if (status == ST_OK) begin
      live[index] = 1'b1;
      taken.push_back(index);
    end
  end
  idle(200);

  // Room in the buckets, then rules staged for delete that later adds may displace
  for (int j = 0; j < 3 && taken.size() != 0; j++) begin
    int index;
    index = taken.pop_front();
    acl_stage_del(.tuple(tuple), .key(keys[index]), .mask(mask));
    live[index] = 1'b0;
  end
  acl_commit();
  for (int j = 0; j < 2 && taken.size() != 0; j++) begin
    int index;
    index = taken.pop_front();
    acl_stage_del(.tuple(tuple), .key(keys[index]), .mask(mask));
    live[index] = 1'b0;
  end
  for (int j = 0; j < 3; j++) begin
    int index;
    index = pick_absent(live);
    acl_stage(.tuple(tuple), .key(keys[index]), .mask(mask), .prio(16'($urandom())),
              .rule(rule_index++), .action(4'(j + 8)));
    last_status(status);
    if (status == ST_OK) begin
      live[index] = 1'b1;
      taken.push_back(index);
    end
  end
  idle(300);
  acl_commit();
  acl_commit();
  idle(100);

  // A rule added and deleted before any commit, then a live rule replaced
  begin
    int index;
    index = pick_absent(live);
    acl_stage(.tuple(tuple), .key(keys[index]), .mask(mask), .prio(16'hFFFF), .rule(16'hDEAD),
              .action(4'hD));
    acl_stage_del(.tuple(tuple), .key(keys[index]), .mask(mask));
    acl_commit();
  end
  for (int j = 0; j < 2 && taken.size() != 0; j++) begin
    int index;
    index = taken[(j == 0) ? 0 : taken.size()-1];
    acl_stage_del(.tuple(tuple), .key(keys[index]), .mask(mask));
    acl_stage(.tuple(tuple), .key(keys[index]), .mask(mask), .prio(16'($urandom())),
              .rule(rule_index++), .action(4'hE));
  end
  acl_commit();
  acl_commit();
  acl_commit();
  idle(200);

  // Every rule out, stash included, so that the tuple takes a new mask
  foreach (live[i]) begin
    if (live[i]) acl_stage_del(.tuple(tuple), .key(keys[i]), .mask(mask));
    live[i] = 1'b0;
  end
  acl_commit();
  begin
    acl_mask_t other_mask;
    other_mask = make_mask(0, 8, 8, 0, 0, 0, 0);
    acl_stage(.tuple(tuple), .key(base), .mask(other_mask), .prio(16'd1), .rule(rule_index),
              .action(4'h2));
    acl_commit();
    idle(100);
    acl_stage_del(.tuple(tuple), .key(base), .mask(other_mask));
    acl_commit();
  end
  wait_commands();
  idle(100);
endtask

// Version corner cases on rules spread over three tuples
static task automatic test_race_acl_versions();
  int tuples[3];
  acl_key_t keys[$];
  int key_tuple[$];
  acl_key_t spares[$];
  int spare_tuple[$];
  bit [15:0] rule_index;

  race_setup();
  table_setup();
  tuples = '{0, 3, NUM_TUPLES - 2};
  rule_index = 16'h0300;
  for (int i = 0; i < 24; i++) begin
    int tuple;
    tuple = tuples[i%3];
    keys.push_back(fresh_rule_key(tuple));
    key_tuple.push_back(tuple);
    race_keys.push_back(keys[i]);
  end
  for (int i = 0; i < 6; i++) begin
    int tuple;
    tuple = tuples[i%3];
    spares.push_back(fresh_rule_key(tuple));
    spare_tuple.push_back(tuple);
    race_keys.push_back(spares[i]);
  end
  race_keys.shuffle();
  race_start();

  foreach (keys[i])
  acl_stage(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])),
            .prio(16'($urandom())), .rule(rule_index++), .action(4'($urandom())));
  acl_commit();

  // Added and deleted before the commit, so never live in either version
  foreach (spares[i]) begin
    acl_stage(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])),
              .prio(16'hFFFF), .rule(16'hBAD0 + 16'(i)), .action(4'hB));
    acl_stage_del(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])));
  end
  idle(100);
  acl_commit();
  acl_commit();

  // Delete and add of the same key before one commit, then commits with nothing staged
  for (int i = 0; i < 6; i++) begin
    acl_stage_del(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])));
    acl_stage(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])),
              .prio(16'($urandom())), .rule(rule_index++), .action(4'($urandom())));
  end
  acl_commit();
  acl_commit();
  acl_commit();
  idle(100);

  // Four staged steps on one key, then a commit
  for (int i = 6; i < 10; i++) begin
    repeat (2) begin
      acl_stage_del(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])));
      acl_stage(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])),
                .prio(16'($urandom())), .rule(rule_index++), .action(4'($urandom())));
    end
  end
  acl_commit();

  // Small batches, each committed straight away, and then commits alone
  for (int batch = 0; batch < 8; batch++) begin
    int i;
    i = $urandom_range(keys.size() - 1);
    acl_stage_del(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])));
    acl_commit();
    acl_stage(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])),
              .prio(16'($urandom())), .rule(rule_index++), .action(4'($urandom())));
    acl_commit();
  end
  repeat (4) acl_commit();

  // Added, deleted and added again before one commit
  for (int i = 3; i < 6; i++) begin
    acl_stage(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])),
              .prio(16'($urandom())), .rule(16'hBAC0 + 16'(i)), .action(4'hA));
    acl_stage_del(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])));
    acl_stage(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])),
              .prio(16'($urandom())), .rule(16'hBAD8 + 16'(i)), .action(4'h9));
  end
  acl_commit();
  idle(100);
  for (int i = 3; i < 6; i++)
  acl_stage_del(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])));
  acl_commit();

  // A tuple emptied and given a new mask while its old and new keys are looked up
  begin
    int tuple;
    acl_mask_t first;
    acl_mask_t second;
    acl_key_t old_key;
    acl_key_t new_key;
    tuple = NUM_TUPLES - 3;
    first = make_mask(1, 24, 24, 0, 16, 1, 0);
    second = make_mask(0, 32, 8, 16, 0, 0, 1);
    old_key = make_key(7, V4, v4(10, 5, 5, 5), v4(10, 6, 6, 6), 100, 200, 6, 3);
    new_key = make_key(8, V4, v4(10, 5, 5, 5), v4(10, 6, 6, 6), 100, 200, 17, 3);
    race_keys.push_back(old_key);
    race_keys.push_back(new_key);
    acl_stage(.tuple(tuple), .key(old_key), .mask(first), .prio(16'd900), .rule(16'h0901),
              .action(4'h3));
    acl_commit();
    idle(100);
    acl_stage_del(.tuple(tuple), .key(old_key), .mask(first));
    acl_commit();
    acl_stage(.tuple(tuple), .key(new_key), .mask(second), .prio(16'd901), .rule(16'h0902),
              .action(4'h4));
    idle(100);
    acl_commit();
    idle(100);
    acl_stage_del(.tuple(tuple), .key(new_key), .mask(second));
    acl_stage(.tuple(tuple), .key(old_key), .mask(first), .prio(16'd902), .rule(16'h0903),
              .action(4'h5));
    acl_commit();
    acl_stage(.tuple(tuple), .key(old_key), .mask(first), .prio(16'd903), .rule(16'h0904),
              .action(4'h6));
    acl_commit();
    idle(100);
  end

  // A staged-only rule of the highest priority over live ones, gone before its commit
  for (int i = 0; i < 3; i++) begin
    acl_stage(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])),
              .prio(16'hFFFF), .rule(16'hBAE0 + 16'(i)), .action(4'hC));
  end
  idle(150);
  for (int i = 0; i < 3; i++)
  acl_stage_del(.tuple(spare_tuple[i]), .key(spares[i]), .mask(tuple_mask_for(spare_tuple[i])));
  acl_commit();
  wait_commands();
  idle(200);
  race_end();
  check_acl_counts();
  race_summary("race_acl_versions");
endtask

// Equal priorities in several tuples, with the rules of one tuple in its stash
static task automatic test_race_acl_tie();
  bit [15:0] tie;
  acl_mask_t exact;
  acl_mask_t wide;
  acl_mask_t mid;
  acl_key_t base;
  acl_key_t wide_key;
  bit [31:0] pairs[4];
  int low;
  int high;
  int second;
  int count;
  bit [3:0] status;
  bit [15:0] rule_index;
  acl_key_t low_keys[$];
  acl_key_t second_keys[$];

  race_setup();
  brl_tb.u_sb.full_allowed = 1'b1;
  tie = 16'h0000;
  low = 1;
  high = NUM_TUPLES - 1;
  second = NUM_TUPLES - 2;
  exact = make_mask(1, 32, 32, 16, 16, 1, 0);
  wide = make_mask(0, 0, 8, 0, 0, 0, 0);
  mid = make_mask(0, 0, 16, 0, 0, 0, 0);
  base = make_key(7, V4, v4(10, 1, 0, 0), v4(10, 77, 0, 0), 0, 0, 17, 0);
  wide_key = base;
  count = 4 * ACL_BUCKET_ENTRIES + ACL_STASH_ENTRIES + 2;
  rule_index = 16'h0400;

  acl_aim_setup(base, exact);
  pick_pairs(ACL_BUCKETS, pairs);
  for (int i = 0; i < count; i++) begin
    low_keys.push_back(acl_aimed(base, exact, pairs[i%4]));
    race_keys.push_back(low_keys[i]);
  end
  pick_pairs(ACL_BUCKETS, pairs);
  for (int i = 0; i < count; i++) begin
    second_keys.push_back(acl_aimed(base, exact, pairs[i%4]));
    race_keys.push_back(second_keys[i]);
  end
  race_keys.push_back(make_key(7, V4, v4(10, 1, 0, 0), v4(10, 78, 0, 1), 0, 0, 17, 0));
  race_keys.push_back(make_key(7, V4, v4(10, 1, 0, 0), v4(11, 77, 0, 1), 0, 0, 17, 0));
  race_keys.shuffle();
  race_start();

  // A wide rule in the highest tuple, then rules of the same priority in a low tuple
  acl_add_commit(high, wide_key, wide, tie, 16'h0F00, 4'h7, status);
  for (int i = 0; i < count; i++)
  acl_add_commit(low, low_keys[i], exact, tie, rule_index++, 4'h1, status);
  idle(300);

  // Tuple 0 covers the same lookups at the same priority, and goes again
  acl_add_commit(0, wide_key, mid, tie, 16'h0000, 4'h0, status);
  idle(200);
  acl_stage_del(.tuple(0), .key(wide_key), .mask(mid));
  acl_commit();
  idle(200);

  // The wide rule one above the others, then back to a tie
  acl_stage_del(.tuple(high), .key(wide_key), .mask(wide));
  acl_stage(.tuple(high), .key(wide_key), .mask(wide), .prio(tie + 1), .rule(16'h0F01),
            .action(4'h8));
  acl_commit();
  idle(200);
  acl_stage_del(.tuple(high), .key(wide_key), .mask(wide));
  acl_stage(.tuple(high), .key(wide_key), .mask(wide), .prio(tie), .rule(16'h0F02),
            .action(4'h9));
  acl_commit();
  idle(200);

  // A second tuple between them filled the same way, then tuple 0 over all of it
  for (int i = 0; i < count; i++)
  acl_add_commit(second, second_keys[i], exact, tie, rule_index++, 4'h2, status);
  idle(200);
  acl_add_commit(0, wide_key, mid, tie, 16'h0E01, 4'h6, status);
  idle(200);
  for (int i = 0; i < count; i += 3) begin
    acl_stage_del(.tuple(low), .key(low_keys[i]), .mask(exact));
    acl_stage_del(.tuple(second), .key(second_keys[i]), .mask(exact));
  end
  acl_commit();
  idle(100);
  acl_stage_del(.tuple(0), .key(wide_key), .mask(mid));
  acl_commit();
  wait_commands();
  idle(300);
  race_end();
  check_acl_counts();
  race_summary("race_acl_tie");
endtask

// Identical routes and rules in VRF 0 and the largest VRF with different results
static task automatic test_race_vrf();
  bit [11:0] vrfs[2];
  bit [127:0] v6_net;
  bit [127:0] v6_host;
  int fams[8];
  bit [127:0] prefixes[8];
  int lengths[8];
  bit [127:0] probes[8];
  int order[$];
  acl_mask_t exact_vrf;
  acl_mask_t any_vrf;
  acl_key_t rule_key;
  int shared_vrf;

  race_setup();
  vrfs = '{0, NUM_VRF - 1};
  v6_net = 128'h2001_0db8_0000_0001 << 64;
  v6_host = v6_net | 128'h5;
  fams = '{V4, V4, V4, V4, V6, V6, V6, V6};
  prefixes = '{v4(0, 0, 0, 0), v4(10, 1, 0, 0), v4(10, 1, 2, 0), v4(10, 1, 2, 3), '0,
               128'h2001_0db8 << 96, v6_net, v6_host};
  lengths = '{0, 16, 24, 32, 0, 32, 64, 128};
  probes = '{v4(10, 1, 2, 3), v4(10, 1, 2, 4), v4(10, 1, 9, 9), v4(11, 1, 1, 1), v6_host,
             v6_host ^ 128'h3, v6_net ^ (128'h1 << 64), 128'h3000 << 112};

  // A VRF whose host buckets coincide with those of VRF 0 in some way, for the same address
  shared_vrf = -1;
  for (int v = 1; v < NUM_VRF && shared_vrf < 0; v++) begin
    bit [31:0] home;
    bit [31:0] other;
    home  = host_pair(0, v6_host);
    other = host_pair(12'(v), v6_host);
    if (home[15:0] == other[15:0] || home[31:16] == other[31:16]) shared_vrf = v;
  end
  $display("race_vrf: VRF %0d shares a host bucket with VRF 0 for the same address", shared_vrf);

  foreach (probes[p]) begin
    race_keys.push_back(route_key_of(vrfs[0], 1'(fams[p]), probes[p]));
    race_keys.push_back(route_key_of(vrfs[1], 1'(fams[p]), probes[p]));
    race_keys.push_back(route_key_of(1, 1'(fams[p]), probes[p]));
    race_keys.push_back(route_key_of(12'(NUM_VRF - 2), 1'(fams[p]), probes[p]));
  end
  if (shared_vrf > 0) race_keys.push_back(route_key_of(12'(shared_vrf), V6, v6_host));
  race_keys.shuffle();
  race_start();

  // Both VRFs filled, then each emptied and refilled while the other stays
  for (int v = 0; v < 2; v++)
  foreach (prefixes[i])
  route_add(.vrf(vrfs[v]), .pfx(prefixes[i]), .len(lengths[i]),
            .nh(20'((v == 0) ? 20'hA0000 : 20'hB0000) | 20'(i)), .fam(1'(fams[i])));
  foreach (prefixes[i]) order.push_back(i);
  for (int pass = 0; pass < 3; pass++) begin
    for (int v = 0; v < 2; v++) begin
      order.shuffle();
      foreach (order[i])
      route_del(.vrf(vrfs[v]), .pfx(prefixes[order[i]]), .len(lengths[order[i]]),
                .fam(1'(fams[order[i]])));
      order.shuffle();
      foreach (order[i])
      route_add(.vrf(vrfs[v]), .pfx(prefixes[order[i]]), .len(lengths[order[i]]),
                .nh(20'((v == 0) ? 20'hA1000 : 20'hB1000) | 20'(pass << 4) | 20'(order[i])),
                .fam(1'(fams[order[i]])));
    end
  end

  // The host route in the VRF that shares its bucket, added and removed under the others
  if (shared_vrf > 0) begin
    repeat (4) begin
      route_add(.vrf(12'(shared_vrf)), .pfx(v6_host), .len(128), .nh(20'hC0128), .fam(V6));
      route_del(.vrf(vrfs[0]), .pfx(v6_host), .len(128), .fam(V6));
      route_add(.vrf(vrfs[0]), .pfx(v6_host), .len(128), .nh(20'hA0128), .fam(V6));
      route_del(.vrf(12'(shared_vrf)), .pfx(v6_host), .len(128), .fam(V6));
    end
  end
  wait_commands();

  // ACL rules of one key in both VRFs and one for any VRF between them in priority
  exact_vrf = make_mask(1, 32, 32, 16, 16, 1, 0);
  any_vrf = make_mask(0, 32, 32, 16, 16, 1, 0);
  rule_key = make_key(0, V4, v4(10, 1, 2, 3), v4(10, 9, 9, 9), 1000, 2000, 6, 0);
  race_stop = 1'b1;
  drain();
  race_keys.delete();
  foreach (vrfs[v]) begin
    acl_key_t key;
    key = rule_key;
    key.vrf = vrfs[v];
    race_keys.push_back(key);
    key.vrf = vrfs[v] ^ 12'h1;
    race_keys.push_back(key);
  end

  // A VRF whose rule of the same key lands in a bucket that VRF 0 lookups read
  shared_vrf = -1;
  for (int v = 1; v < NUM_VRF && shared_vrf < 0; v++) begin
    acl_key_t key;
    bit [31:0] home;
    bit [31:0] other;
    key = rule_key;
    key.vrf = 12'(v);
    home = acl_pair(rule_key, exact_vrf);
    other = acl_pair(key, exact_vrf);
    if (home[15:0] == other[15:0] || home[31:16] == other[31:16]) shared_vrf = v;
  end
  $display("race_vrf: VRF %0d shares an ACL bucket with VRF 0 for the same key", shared_vrf);
  if (shared_vrf > 0) begin
    acl_key_t key;
    key = rule_key;
    key.vrf = 12'(shared_vrf);
    race_keys.push_back(key);
  end
  race_start();
  for (int pass = 0; pass < 3; pass++) begin
    acl_key_t key;
    key = rule_key;
    key.vrf = vrfs[0];
    acl_stage(.tuple(4), .key(key), .mask(exact_vrf), .prio(16'd10), .rule(16'h00A1),
              .action(4'h1));
    key.vrf = vrfs[1];
    acl_stage(.tuple(4), .key(key), .mask(exact_vrf), .prio(16'd20), .rule(16'h00B1),
              .action(4'h2));
    acl_stage(.tuple(5), .key(key), .mask(any_vrf), .prio(16'd15), .rule(16'h00C1),
              .action(4'h3));
    if (shared_vrf > 0) begin
      key.vrf = 12'(shared_vrf);
      acl_stage(.tuple(4), .key(key), .mask(exact_vrf), .prio(16'd30), .rule(16'h00D1),
                .action(4'h4));
    end
    acl_commit();
    idle(150);
    key.vrf = vrfs[pass%2];
    acl_stage_del(.tuple(4), .key(key), .mask(exact_vrf));
    acl_commit();
    idle(150);
    key.vrf = vrfs[(pass+1)%2];
    acl_stage_del(.tuple(4), .key(key), .mask(exact_vrf));
    acl_stage_del(.tuple(5), .key(key), .mask(any_vrf));
    if (shared_vrf > 0) begin
      key.vrf = 12'(shared_vrf);
      acl_stage_del(.tuple(4), .key(key), .mask(exact_vrf));
    end
    acl_commit();
    idle(100);
  end
  wait_commands();
  race_end();
  check_route_counts();
  check_acl_counts();
  check_bank_words("race_vrf");
  race_summary("race_vrf");
endtask

// One key matched by a low rule that stays and a high rule that moves to another tuple at every
// commit, with filler rules in the same batch so that cleanup runs long. A lookup that saw the
// old high rule cleaned away before the new one is live would return the low rule, which
// neither version gives.
static task automatic test_race_acl_swap();
  acl_mask_t exact;
  acl_mask_t wide;
  acl_key_t key;
  acl_key_t fillers[$];
  int high_tuple;
  int rounds;
  bit [15:0] high_prio;

  race_setup();
  table_setup();
  rounds = 16;
  void'($value$plusargs("ROUNDS=%d", rounds));
  exact = make_mask(1, 32, 32, 16, 16, 1, 0);
  wide = make_mask(0, 0, 8, 0, 0, 0, 0);
  key = make_key(2, V4, v4(10, 3, 3, 3), v4(10, 200, 1, 1), 5000, 443, 6, 0);

  repeat (4) race_keys.push_back(key);
  begin
    acl_key_t other;
    other = key;
    other.dport = 444;
    race_keys.push_back(other);
  end
  race_start();

  acl_stage(.tuple(1), .key(key), .mask(wide), .prio(16'd50), .rule(16'h0050), .action(4'h5));
  high_tuple = 2;
  high_prio = 16'd100;
  acl_stage(.tuple(high_tuple), .key(key), .mask(exact), .prio(high_prio), .rule(16'h5000),
            .action(4'hA));
  acl_commit();

  for (int round = 0; round < rounds; round++) begin
    int batch;
    batch = (round % 4 == 3) ? 0 : $urandom_range(40, 8);

    // Old fillers out and new ones in, between the two halves of the swap
    acl_stage_del(.tuple(high_tuple), .key(key), .mask(exact));
    while (fillers.size() != 0) begin
      acl_stage_del(.tuple(6), .key(fillers[0]), .mask(tuple_mask_for(6)));
      void'(fillers.pop_front());
    end
    repeat (batch) begin
      fillers.push_back(fresh_rule_key(6));
      acl_stage(.tuple(6), .key(fillers[$]), .mask(tuple_mask_for(6)), .prio(16'($urandom())),
                .rule(16'($urandom())), .action(4'($urandom())));
      if (race_keys.size() < 12) race_keys.push_back(fillers[$]);
    end
    high_tuple = (high_tuple == 2) ? 5 : 2;
    high_prio = (high_prio == 16'd100) ? 16'd200 : 16'd100;
    acl_stage(.tuple(high_tuple), .key(key), .mask(exact), .prio(high_prio),
              .rule(16'h5001 + 16'(round)), .action(4'(round)));
    acl_commit();
    if (round % 5 == 4) acl_commit();
  end
  wait_commands();
  idle(200);
  race_end();
  check_acl_counts();
  race_summary("race_acl_swap");
endtask

// A node bank filled to table full, then deletes that each free one word of it with an add
// right behind that needs one word there and must succeed. An allocation waits for its bank's
// quarantine before it answers out-of-memory.
static task automatic test_race_route_oom();
  route_key_t singles[$];
  route_key_t waiting[$];
  bit ok;
  bit level_short;
  bit [3:0] status;
  bit [31:0] data;

  race_setup();
  brl_tb.u_sb.full_allowed = 1'b1;
  fill_start(12'(NUM_VRF - 1));
  for (int i = 0; i < 20; i++) begin
    route_key_t key;
    key = (i < 16) ? fill_route(1'b1, i) : fill_route(1'b0, 17 * i);
    key.pfx |= random_addr() & ~addr_mask(key.len);
    race_keys.push_back(route_key_of(fill_vrf, V6, key.pfx));
  end

  // Eight sparse routes, the dense fill, then eight sparse routes that find no word
  for (int i = 0; i < 8; i++) begin
    fill_add(fill_route(1'b1, i), 20'h80000 + 20'(i), ok, level_short);
    if (!ok) fail("a sparse route was refused in an almost empty table");
    else singles.push_back(fill_route(1'b1, i));
  end
  fill_dense();
  for (int i = 8; i < 16; i++) begin
    fill_add(fill_route(1'b1, i), 20'h80000 + 20'(i), ok, level_short);
    if (ok) singles.push_back(fill_route(1'b1, i));
    else waiting.push_back(fill_route(1'b1, i));
  end
  $display("race_route_oom: %0d sparse routes held and %0d refused with level %0d full",
           singles.size(), waiting.size(), fill_level);
  if (waiting.size() == 0) fail($sformatf("level %0d never ran out", fill_level));

  // A delete frees a word and an add that needs one follows at once
  race_start();
  singles.shuffle();
  for (int round = 0; round < 8 && waiting.size() != 0; round++) begin
    route_key_t out;
    route_key_t in;
    out = singles.pop_front();
    in  = waiting.pop_front();
    route_del(.vrf(out.vrf), .pfx(out.pfx), .len(out.len), .fam(V6));
    idle($urandom_range(3) * 15);
    brl_tb.u_sb.full_allowed = 1'b0;
    route_add(.vrf(in.vrf), .pfx(in.pfx), .len(in.len), .nh(20'hF0000 + 20'(round)), .fam(V6));
    last_status(status);
    brl_tb.u_sb.full_allowed = 1'b1;
    check_equal("add behind a delete that freed its word", status, ST_OK);
    singles.push_back(in);
    waiting.push_back(out);
  end
  wait_engines_idle();
  reg_read(REG_LARGEST_CLASS + 12'(4 * fill_level), data);
  check_equal("largest free run of the full level after the swaps", data, 0);

  race_end();
  check_route_counts();
  check_bank_words("race_route_oom");
  race_summary("race_route_oom");
endtask

// Route and ACL commands on the same lookup keys in random order, so that both engines
// compete for idle slots while every key is looked up in turn
static task automatic test_race_mixed();
  acl_key_t keys[$];
  int key_tuple[$];
  int steps;

  race_setup();
  table_setup();
  steps = 300;
  void'($value$plusargs("STEPS=%d", steps));
  for (int i = 0; i < 12; i++) begin
    int tuple;
    tuple = (i % 3 == 2) ? 3 : 1;
    keys.push_back(fresh_rule_key(tuple));
    key_tuple.push_back(tuple);
    race_keys.push_back(keys[i]);
  end
  race_start();

  for (int step = 0; step < steps; step++) begin
    int i;
    int len;
    i = $urandom_range(keys.size() - 1);
    len = keys[i].fam ? 48 : 24;
    case ($urandom_range(9))
      0, 1: route_add(.vrf(keys[i].vrf), .pfx(keys[i].dst), .len(len), .nh(20'($urandom())),
                      .fam(keys[i].fam));
      2: route_add(.vrf(keys[i].vrf), .pfx(keys[i].dst), .len(len + 8), .nh(20'($urandom())),
                   .fam(keys[i].fam));
      3: route_del(.vrf(keys[i].vrf), .pfx(keys[i].dst), .len(len), .fam(keys[i].fam));
      4: route_del(.vrf(keys[i].vrf), .pfx(keys[i].dst), .len(len + 8), .fam(keys[i].fam));
      5, 6:
      acl_stage(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])),
                .prio(16'($urandom())), .rule(16'($urandom())), .action(4'($urandom())));
      7: acl_stage_del(.tuple(key_tuple[i]), .key(keys[i]), .mask(tuple_mask_for(key_tuple[i])));
      default: acl_commit();
    endcase
  end
  wait_commands();
  race_end();
  check_route_counts();
  check_bank_words("race_mixed");
  check_acl_counts();
  race_summary("race_mixed");
endtask
