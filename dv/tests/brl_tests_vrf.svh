// One route of each family in every VRF

static bit [127:0] fill_v4_addr[NUM_VRF];
static bit [127:0] fill_v6_addr[NUM_VRF];
static bit [19:0] fill_v4_nh[NUM_VRF];
static bit [19:0] fill_v6_nh[NUM_VRF];
static int fill_v4_seq[NUM_VRF];
static int fill_v6_seq[NUM_VRF];

// Polls STATUS until the route engine and its quarantine are idle, so that
// FREE_WORDS and LARGEST_CLASS are exact
static task automatic vrf_fill_settle(input string what);
  bit [31:0] data;
  int polls;
  polls = 0;
  do begin
    reg_read(REG_STATUS, data);
    polls++;
  end while (data[1] && polls < 1000);
  if (data[1]) fail($sformatf("%s: route engine still busy, STATUS 0x%08h", what, data));
endtask

static task automatic vrf_fill_check_banks(input string what, input bit emptied);
  string free_line;
  string model_line;
  bit [31:0] data;
  free_line  = "";
  model_line = "";
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    int expected;
    expected = bank_granules[bank] - bank_used[bank];
    reg_read(REG_FREE_WORDS + 12'(4 * bank), data);
    free_line  = {free_line, $sformatf(" %0d", data)};
    model_line = {model_line, $sformatf(" %0d", expected)};
    check_equal($sformatf("%s: FREE_WORDS[%0d]", what, bank), data, expected);
    if (emptied) begin
      reg_read(REG_LARGEST_CLASS + 12'(4 * bank), data);
      check_equal($sformatf("%s: LARGEST_CLASS[%0d]", what, bank), data, PAGE_GRANULES);
    end
  end
  $display("%s: FREE_WORDS L0..L15 and result bank:%s", what, free_line);
  $display("%s: model's free words L0..L15 and result bank:%s", what, model_line);
  check_route_counts();
endtask

// Each route's own address, the same address in the next VRF, and an IPv6
// lookup whose upper bits are the IPv4 route's address
static function automatic void vrf_fill_probes();
  probe_keys.delete();
  probe_expected.delete();
  for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
    bit [11:0] next_vrf;
    acl_key_t key;
    next_vrf = 12'((vrf + 1) % NUM_VRF);

    key = '0;
    key.vrf = 12'(vrf);
    key.fam = V4;
    key.dst = random_addr();
    key.dst[31:0] = fill_v4_addr[vrf][31:0];
    probe_keys.push_back(key);
    key.vrf = next_vrf;
    probe_keys.push_back(key);

    key.vrf = 12'(vrf);
    key.fam = V6;
    key.dst = inside_prefix(V6, fill_v6_addr[vrf], 64);
    probe_keys.push_back(key);
    key.vrf = next_vrf;
    probe_keys.push_back(key);

    // Same first 32 bits as the IPv4 route, next 32 flipped away from the /64
    key.vrf = 12'(vrf);
    key.dst = {fill_v4_addr[vrf][31:0], ~fill_v6_addr[vrf][95:64], $urandom(), $urandom()};
    probe_keys.push_back(key);
  end
  foreach (probe_keys[i])
  probe_expected.push_back(route_expectation(probe_keys[i].vrf, probe_keys[i].fam,
                                             probe_keys[i].dst));
endfunction

static function automatic void vrf_fill_report(input string what, input int seqs[NUM_VRF],
                                               input bit fam);
  string family;
  int first_vrf;
  int refused;
  int status;
  family = (fam == V4) ? "IPv4" : "IPv6";
  first_vrf = -1;
  refused = 0;
  for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
    status = brl_tb.u_sb.status_of_seq.exists(seqs[vrf]) ?
        brl_tb.u_sb.status_of_seq[seqs[vrf]] : -1;
    if (status == ST_OK) continue;
    refused++;
    if (first_vrf < 0) first_vrf = vrf;
  end
  if (refused == 0) begin
    $display("vrf_fill: %0d of %0d %s %s ok", NUM_VRF, NUM_VRF, family, what);
    return;
  end
  status = brl_tb.u_sb.status_of_seq.exists(seqs[first_vrf]) ?
      brl_tb.u_sb.status_of_seq[seqs[first_vrf]] : -1;
  $display("vrf_fill: %0d of %0d %s %s ok, and VRF %0d is the first with status %0d (command %0d)",
           NUM_VRF - refused, NUM_VRF, family, what, first_vrf, status, seqs[first_vrf]);
  fail($sformatf("vrf_fill: %0d %s %s not ok", refused, family, what));
endfunction

static task automatic test_vrf_fill();
  longint load_start;
  longint delete_start;

  // The watchdog is raised to the requirements' 400 clocks a command, because
  // the large build runs 16,384 commands one at a time
  brl_tb.watchdog_limit = 1_000_000 + 4 * NUM_VRF * 400;
  start();
  read_bank_sizes();
  thin_period = 1;
  brl_tb.u_sb.check_period = 1;
  capture_on = 1'b0;
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 25;
  brl_tb.u_lookup.res_ready_percent = 90;

  // The IPv6 /64 shares its first 32 bits with the IPv4 /32 of its VRF, so
  // both families walk the same path through levels 0 to 7
  for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
    fill_v4_addr[vrf] = {96'b0, $urandom()};
    fill_v6_addr[vrf] = {fill_v4_addr[vrf][31:0], $urandom(), 64'b0};
    fill_v4_nh[vrf] = {7'($urandom()), 12'(vrf), 1'b0};
    fill_v6_nh[vrf] = {7'($urandom()), 12'(vrf), 1'b1};
  end

  // Load
  stream_on();
  load_start = brl_tb.u_sb.cycle;
  for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
    route_add(.vrf(12'(vrf)), .pfx(fill_v4_addr[vrf]), .len(32), .nh(fill_v4_nh[vrf]), .fam(V4));
    fill_v4_seq[vrf] = last_seq();
    route_add(.vrf(12'(vrf)), .pfx(fill_v6_addr[vrf]), .len(64), .nh(fill_v6_nh[vrf]), .fam(V6));
    fill_v6_seq[vrf] = last_seq();
  end
  wait_commands();
  $display("vrf_fill: %0d adds in %0d clocks, %0d table full", 2 * NUM_VRF,
           brl_tb.u_sb.cycle - load_start, brl_tb.u_sb.full_count);
  vrf_fill_report("adds", fill_v4_seq, V4);
  vrf_fill_report("adds", fill_v6_seq, V6);
  stream_off();

  // Table contents and occupancy
  vrf_fill_probes();
  run_probes("vrf_fill probes of the full table", 1'b1, 1'b0);
  vrf_fill_settle("vrf_fill loaded");
  vrf_fill_check_banks("vrf_fill loaded", 1'b0);

  // Every route deleted
  stream_on();
  delete_start = brl_tb.u_sb.cycle;
  for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
    route_del(.vrf(12'(vrf)), .pfx(fill_v4_addr[vrf]), .len(32), .fam(V4));
    fill_v4_seq[vrf] = last_seq();
    route_del(.vrf(12'(vrf)), .pfx(fill_v6_addr[vrf]), .len(64), .fam(V6));
    fill_v6_seq[vrf] = last_seq();
  end
  wait_commands();
  $display("vrf_fill: %0d deletes in %0d clocks", 2 * NUM_VRF, brl_tb.u_sb.cycle - delete_start);
  vrf_fill_report("deletes", fill_v4_seq, V4);
  vrf_fill_report("deletes", fill_v6_seq, V6);
  stream_off();

  vrf_fill_probes();
  run_probes("vrf_fill probes of the emptied table", 1'b1, 1'b0);
  vrf_fill_settle("vrf_fill emptied");
  vrf_fill_check_banks("vrf_fill emptied", 1'b1);
endtask
