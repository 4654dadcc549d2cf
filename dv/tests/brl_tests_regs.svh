// Register fields and command fields that the other tests leave unchecked

static bit regs_sampling;
static bit regs_sampler_done;
static bit [31:0] regs_status_ones;
static bit [31:0] regs_status_zeros;
static int regs_status_reads;

// Register write with the response the address calls for. Address bits [1:0] are ignored,
// so any byte address inside CONTROL is a CONTROL write.
static task automatic regs_write(input bit [11:0] addr, input bit [31:0] data,
                                 input bit [3:0] strb = 4'hF);
  bit [1:0] resp;
  bit is_control;
  is_control = ((addr & 12'hFFC) == REG_CONTROL);
  if (is_control && strb[0]) begin
    brl_tb.u_sb.default_history.push_back(data[3:0]);
    brl_tb.u_sb.default_write_open = 1'b1;
    brl_tb.u_sb.default_action = data[3:0];
  end
  brl_tb.u_axil.write(addr, data, resp, strb);
  brl_tb.u_sb.default_write_open = 1'b0;
  check_equal($sformatf("write response of 0x%03h", addr), resp, is_control ? 2'b00 : 2'b10);
  if (is_control && strb[1] && data[8]) model_clear_counters();
endtask

// STATUS read back to back until regs_sampling drops, keeping every bit seen at 1 and at 0
static task automatic regs_status_sampler();
  regs_sampler_done = 1'b0;
  regs_status_ones = '0;
  regs_status_zeros = '0;
  regs_status_reads = 0;
  while (regs_sampling) begin
    bit [31:0] data;
    reg_read(REG_STATUS, data);
    regs_status_ones |= data;
    regs_status_zeros |= ~data;
    regs_status_reads++;
  end
  regs_sampler_done = 1'b1;
endtask

static task automatic regs_sampler_stop();
  regs_sampling = 1'b0;
  wait (regs_sampler_done);
endtask

// Every register at its reset value, with the build parameters of the model
static task automatic regs_expect_reset_values(input string what);
  bit [11:0] zeros[$];
  reg_expect(REG_ID, ID_VALUE, {what, ": ID"});
  reg_expect(REG_VERSION, VERSION_VALUE, {what, ": VERSION"});
  reg_expect(REG_BUILD0, {7'b0, LARGE_BUILD, 8'(NUM_TUPLES), 16'(NUM_VRF)}, {what, ": BUILD0"});
  reg_expect(REG_BUILD1, {8'($clog2(RESULT_SLOTS / 4)), 8'($clog2(ACL_BUCKETS)),
                          8'($clog2(HOST_BUCKETS)), 8'(LOOKUP_LATENCY)}, {what, ": BUILD1"});
  reg_expect(REG_STATUS, 32'h1, {what, ": STATUS"});
  zeros = {
    REG_CONTROL,
    REG_LOOKUPS,
    REG_WALKS,
    REG_BUBBLES,
    REG_MALFORMED,
    REG_CPL_OK,
    REG_CPL_FULL,
    REG_CPL_NOTFOUND,
    REG_CPL_DUPLICATE,
    REG_CPL_INVALID,
    REG_ROUTES_V4,
    REG_ROUTES_V6,
    REG_HOST_ROUTES,
    REG_ACL_V0,
    REG_ACL_V1,
    REG_LAST_ERROR
  };
  foreach (zeros[i]) reg_expect(zeros[i], 0, $sformatf("%s: 0x%03h", what, zeros[i]));
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    reg_expect(REG_FREE_WORDS + 12'(4 * bank),
               (bank == RESULT_BANK) ? RESULT_SLOTS : NODE_BANK_WORDS[bank],
               $sformatf("%s: FREE_WORDS[%0d]", what, bank));
    reg_expect(REG_LARGEST_CLASS + 12'(4 * bank), PAGE_GRANULES,
               $sformatf("%s: LARGEST_CLASS[%0d]", what, bank));
  end
endtask

// Byte addresses 1 to 3 of a register reach the register
static task automatic test_regs_unaligned();
  bit [11:0] stable[$];
  bit [31:0] aligned;
  bit [31:0] data;

  start();
  route_add(.vrf(2), .pfx(v4(10, 2, 0, 0)), .len(16), .nh(20'h00216));
  route_del(.vrf(2), .pfx(v4(10, 9, 0, 0)), .len(16));
  wait_engines_idle();
  regs_write(REG_CONTROL, 32'h5);

  // Reads
  stable = {
    REG_ID,
    REG_VERSION,
    REG_BUILD0,
    REG_BUILD1,
    REG_STATUS,
    REG_CONTROL,
    REG_CPL_OK,
    REG_CPL_NOTFOUND,
    REG_ROUTES_V4,
    REG_LAST_ERROR,
    REG_FREE_WORDS + 12'h14,
    REG_FREE_WORDS + 12'h40,
    REG_LARGEST_CLASS + 12'h40,
    12'h018,
    12'h148
  };
  foreach (stable[i]) begin
    reg_read(stable[i], aligned);
    for (int offset = 1; offset < 4; offset++) begin
      reg_read(stable[i] + 12'(offset), data);
      check_equal($sformatf("read of 0x%03h beside 0x%03h", stable[i] + 12'(offset), stable[i]),
                  data, aligned);
    end
  end

  // Writes inside CONTROL, then inside read-only registers
  for (int offset = 1; offset < 4; offset++) begin
    regs_write(REG_CONTROL + 12'(offset), 32'(8 + offset), 4'h1);
    reg_expect(REG_CONTROL, 32'(8 + offset), $sformatf("CONTROL after a write of 0x%03h",
                                                       REG_CONTROL + 12'(offset)));
    expect_acl(random_v4_key(), 0, 0, 4'(8 + offset));
  end
  regs_write(REG_ID + 12'h1, 32'h0);
  regs_write(REG_STATUS + 12'h3, 32'h0);
  regs_write(REG_LOOKUPS + 12'h2, 32'h0);
  reg_expect(REG_ID, ID_VALUE, "ID after a write of 0x001");
  reg_expect(REG_CONTROL, 32'hB, "CONTROL after refused writes");

  // Counter clear through byte address 0x017
  reg_read(REG_LOOKUPS, data);
  if (data == 0) fail("no lookups counted before the clear");
  regs_write(REG_CONTROL + 12'h3, 32'h0000_0100, 4'h2);
  reg_expect(REG_LOOKUPS, 0, "LOOKUPS after a clear written to 0x017");
  reg_expect(REG_CPL_OK, 0, "CPL_OK after a clear written to 0x017");
  reg_expect(REG_CONTROL, 32'hB, "CONTROL after a clear written to 0x017");
endtask

// STATUS busy bits rise while the engines work and fall once they are done
static task automatic test_regs_status_busy();
  acl_mask_t masks[2];
  acl_key_t rules[$];
  bit [31:0] data;

  start();
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_lookup.load_percent = 70;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none

  // Idle block
  for (int i = 0; i < 20; i++) begin
    reg_read(REG_STATUS, data);
    check_equal("STATUS with no command sent", data, 32'h1);
  end

  // Route adds and deletes, with every delete freeing arrays
  regs_sampling = 1'b1;
  fork
    regs_status_sampler();
  join_none
  for (int i = 0; i < 16; i++)
    route_add(.vrf(12'(40 + i % 4)), .pfx(v4(10, 8'(i), 8'(i), 0)), .len(24), .nh(20'(i)));
  for (int i = 0; i < 16; i++)
    route_del(.vrf(12'(40 + i % 4)), .pfx(v4(10, 8'(i), 8'(i), 0)), .len(24));
  wait_commands();
  regs_sampler_stop();
  $display("regs_status_busy: route phase, %0d STATUS reads, bits seen at 1 %05b and at 0 %05b",
           regs_status_reads, regs_status_ones[4:0], regs_status_zeros[4:0]);
  if (!regs_status_ones[1]) fail("STATUS bit 1 never read 1 over 32 route commands");
  if (regs_status_zeros[0]) fail("STATUS bit 0 read 0 after initialization");
  if (regs_status_ones[2] || regs_status_ones[4])
    fail($sformatf("ACL bits of STATUS read 1 with no ACL command, seen 0x%08h",
                   regs_status_ones));
  wait_engines_idle();
  for (int i = 0; i < 20; i++) begin
    reg_read(REG_STATUS, data);
    check_equal("STATUS once the route engine is idle", data, 32'h1);
  end

  // ACL stage adds in two tuples, then a commit and its cleanup
  masks[0] = make_mask(1, 24, 24, 0, 16, 1, 0);
  masks[1] = make_mask(0, 16, 32, 0, 0, 1, 0);
  for (int i = 0; i < 96; i++) rules.push_back(random_v4_key());
  regs_sampling = 1'b1;
  fork
    regs_status_sampler();
  join_none
  foreach (rules[i])
  acl_stage(.tuple(i % 2), .key(rules[i]), .mask(masks[i%2]), .prio(16'($urandom())),
            .rule(16'(16'h0300 + i)), .action(4'($urandom())));
  acl_commit();
  wait_commands();
  repeat (200) @(posedge brl_tb.clk);
  regs_sampler_stop();
  $display("regs_status_busy: ACL phase, %0d STATUS reads, bits seen at 1 %05b and at 0 %05b",
           regs_status_reads, regs_status_ones[4:0], regs_status_zeros[4:0]);
  if (!regs_status_ones[2]) fail("STATUS bit 2 never read 1 over 96 stage adds");
  if (!regs_status_ones[3] || !regs_status_zeros[3])
    fail("STATUS bit 3 did not move from version 0 to version 1 over the commit");
  if (!regs_status_ones[4]) fail("STATUS bit 4 never read 1 after a commit of 96 rules");
  if (regs_status_ones[1]) fail("STATUS bit 1 read 1 with no route command");
  check_acl_counts();
  wait_engines_idle();
  stream_stop = 1'b1;
  drain();
  reg_read(REG_STATUS, data);
  check_equal("STATUS after the commit", data, {28'b0, acl_active_version, 3'b001});
endtask

// Every register back at its reset value after a reset that follows real work
static task automatic test_regs_reset_values();
  bit [31:0] data;
  int seq;

  start();
  regs_expect_reset_values("after the first reset");

  // Routes of every kind, an error, a commit, a default action and forced bubbles
  brl_tb.u_lookup.load_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 100;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none
  for (int i = 0; i < 24; i++)
    route_add(.vrf(12'(5 + i % 3)), .pfx(v4(10, 8'(i), 0, 0)), .len(16 + i % 9), .nh(20'(i)));
  route_add(.vrf(5), .pfx(128'h2001_0db8 << 96), .len(32), .nh(20'h00632), .fam(V6));
  route_add(.vrf(5), .pfx(128'h2001_0db8 << 96 | 128'h1), .len(128), .nh(20'h00628), .fam(V6));
  route_del(.vrf(5), .pfx(v4(11, 0, 0, 0)), .len(8));
  acl_stage(.tuple(1), .key(random_v4_key()), .mask(make_mask(0, 8, 8, 0, 0, 0, 0)), .prio(3),
            .rule(16'h0033), .action(3));
  acl_commit();
  wait_commands();
  regs_write(REG_CONTROL, 32'hD);
  stream_stop = 1'b1;
  drain();

  // Preconditions
  reg_read(REG_BUBBLES, data);
  if (data == 0) fail("no forced bubble before the reset, so BUBBLES is not exercised");
  reg_read(REG_STATUS, data);
  check_equal("STATUS active version before the reset", data[3], 1);
  check_equal("model's last error status", last_error[27:24], ST_NOT_FOUND);
  reg_expect(REG_LAST_ERROR, {4'b0, last_error}, "LAST_ERROR before the reset");
  reg_read(REG_FREE_WORDS + 12'h40, data);
  if (data >= RESULT_SLOTS) fail("no result slot in use before the reset");

  // Reset with nothing in flight, then every register
  brl_tb.reset_pulse(4);
  wait_init();
  regs_expect_reset_values("after a reset of a loaded block");
  expect_route(5, V4, v4(10, 3, 1, 1), 0, 0, 0);
  expect_acl(random_v4_key(), 0, 0, 0);

  // Counts restart from zero
  route_add(.vrf(5), .pfx(v4(10, 3, 0, 0)), .len(16), .nh(20'h00516));
  seq = last_seq();
  expect_status(seq, ST_OK, "route add after the reset");
  reg_expect(REG_ROUTES_V4, 1, "ROUTES_V4 after one add");
  reg_expect(REG_CPL_OK, 1, "CPL_OK after one add");
  reg_expect(REG_LOOKUPS, 2, "LOOKUPS after two lookups");
endtask

// Counters that other work must leave alone
static task automatic test_regs_counter_scope();
  bit [31:0] walks;
  bit [31:0] bubbles;
  bit [31:0] lookups;
  acl_mask_t mask;

  start();
  route_add(.vrf(1), .pfx(v4(10, 1, 0, 0)), .len(16), .nh(20'h00116));
  wait_engines_idle();
  reg_read(REG_WALKS, walks);
  reg_read(REG_BUBBLES, bubbles);
  reg_read(REG_LOOKUPS, lookups);
  check_equal("WALKS after one route add from reset", walks, 1);

  // Lookups alone, one a clock with the result port free
  brl_tb.u_lookup.load_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 100;
  for (int i = 0; i < 2000; i++) begin
    acl_key_t key;
    key = random_v4_key();
    if (i % 7 == 0) key.vrf = 12'h0FFF;
    void'(brl_tb.u_lookup.post(key));
  end
  drain();
  reg_expect(REG_WALKS, walks, "WALKS after lookups alone");
  reg_expect(REG_BUBBLES, bubbles, "BUBBLES after lookups alone");
  reg_expect(REG_LOOKUPS, lookups + 2000, "LOOKUPS after 2000 lookups");

  // Requests held back by the result port are counted once accepted
  brl_tb.u_lookup.res_ready_percent = 0;
  for (int i = 0; i < 600; i++) void'(brl_tb.u_lookup.post(random_v4_key()));
  repeat (800) @(posedge brl_tb.clk);
  reg_expect(REG_LOOKUPS, brl_tb.u_sb.lookups_accepted, "LOOKUPS with the result port held");
  if (brl_tb.u_lookup.pending.size() == 0) fail("every request was accepted with no result taken");
  brl_tb.u_lookup.res_ready_percent = 100;
  drain();
  reg_expect(REG_LOOKUPS, brl_tb.u_sb.lookups_accepted, "LOOKUPS after the results left");

  // ACL commands under lookups make no trie walk
  mask = make_mask(1, 16, 16, 0, 0, 1, 0);
  brl_tb.u_lookup.load_percent = 60;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none
  for (int i = 0; i < 24; i++) begin
    acl_stage(.tuple(2), .key(random_v4_key()), .mask(mask), .prio(16'(i)),
              .rule(16'(16'h0700 + i)), .action(4'(i)));
    if (i % 8 == 7) acl_commit();
  end
  acl_stage_del(.tuple(2), .key(random_v4_key()), .mask(mask));
  wait_commands();
  stream_stop = 1'b1;
  drain();
  reg_expect(REG_WALKS, walks, "WALKS after ACL commands");

  // Argument errors are not malformed packets
  route_add(.vrf(1), .pfx(v4(10, 0, 0, 0)), .len(33), .nh(1));
  acl_stage(.tuple(2), .key(random_v4_key()), .mask(make_mask(1, 8, 8, 0, 0, 1, 0)), .prio(1),
            .rule(1), .action(1));
  wait_commands();
  reg_expect(REG_MALFORMED, 0, "MALFORMED after argument errors");
  reg_expect(REG_CPL_INVALID, status_count[ST_INVALID], "CPL_INVALID after argument errors");
  check_equal("model invalid count", status_count[ST_INVALID], 2);
  reg_expect(REG_WALKS, walks, "WALKS after an invalid route add");

  // One walk per valid route command, whatever its status
  route_add(.vrf(1), .pfx(v4(10, 1, 0, 0)), .len(16), .nh(20'h00117));
  route_del(.vrf(1), .pfx(v4(10, 9, 0, 0)), .len(16));
  wait_commands();
  reg_expect(REG_WALKS, walks + 2, "WALKS after a duplicate add and a delete not found");
endtask

// Reserved bits, fields a command does not use, and address bits beyond the length
static task automatic test_regs_cmd_reserved();
  bit [127:0] beats[$];
  acl_key_t key;
  acl_key_t probe;
  acl_mask_t mask;
  bit [127:0] noise;
  int seq;

  start();
  brl_tb.u_lookup.load_percent = 40;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none

  // IPv4 prefix with bits above [31:0] and below the length set
  noise = {$urandom(), $urandom(), $urandom(), 32'h0};
  build_route(beats, OP_ROUTE_ADD, 16'h5100, 9, V4, 16, noise | v4(10, 1, 2, 3), 20'h00916);
  send_raw(beats);
  expect_status(last_seq(), ST_OK, "IPv4 route add with upper and host bits set");
  expect_route(9, V4, v4(10, 1, 77, 1), 1, 20'h00916, 16);
  route_add(.vrf(9), .pfx(v4(10, 1, 0, 0)), .len(16), .nh(20'h00917));
  expect_status(last_seq(), ST_DUPLICATE, "add of 10.1.0.0/16 over 10.1.2.3/16");
  expect_route(9, V4, v4(10, 1, 200, 1), 1, 20'h00916, 16);

  // Route delete with a next hop and every reserved bit set
  build_route(beats, OP_ROUTE_DEL, 16'h5101, 9, V4, 16, ~noise & ~128'hFFFF_FFFF | v4(10, 1, 9, 9),
              20'hFFFFF);
  beats[0][27:24]  = '1;
  beats[0][47:41]  = '1;
  beats[0][63:56]  = '1;
  beats[0][127:84] = '1;
  send_raw(beats);
  expect_status(last_seq(), ST_OK, "route delete with a next hop and reserved bits set");
  expect_route(9, V4, v4(10, 1, 77, 1), 0, 0, 0);

  // IPv6 route with reserved bits set, and a host route
  build_route(beats, OP_ROUTE_ADD, 16'h5102, 9, V6, 48, 128'h2001_0db8_0042 << 80 | 128'hFFFF,
              20'h00948);
  beats[0][27:24]  = '1;
  beats[0][47:41]  = '1;
  beats[0][63:56]  = '1;
  beats[0][127:84] = '1;
  send_raw(beats);
  expect_status(last_seq(), ST_OK, "IPv6 route add with reserved bits set");
  expect_route(9, V6, 128'h2001_0db8_0042_1234 << 64, 1, 20'h00948, 48);

  // ACL stage add with every reserved bit set and IPv4 addresses with upper bits
  mask = make_mask(1, 24, 16, 8, 16, 1, 1);
  key = make_key(9, V4, noise | v4(172, 16, 5, 99), ~noise & ~128'hFFFF_FFFF | v4(192, 168, 7, 1),
                 16'h1234, 16'h01BB, 8'd6, 6'd18);
  build_acl(beats, OP_ACL_ADD, 16'h5103, 4'd3, key, mask, 16'd700, 16'h0903, 4'd5);
  beats[0][47:41]  = '1;
  beats[0][87:84]  = '1;
  beats[0][127:102] = '1;
  beats[3][55:53]  = '1;
  beats[3][63:61]  = '1;
  beats[3][127:67] = '1;
  send_raw(beats);
  expect_status(last_seq(), ST_OK, "ACL stage add with reserved bits set");
  acl_commit();
  wait_commands();
  probe = make_key(9, V4, v4(172, 16, 5, 1), v4(192, 168, 9, 9), 16'h12FF, 16'h01BB, 8'd6, 6'd18);
  expect_acl(probe, 1, 16'h0903, 4'd5);
  probe.sport = 16'h1334;
  expect_acl(probe, 0, 0, 0);

  // ACL stage delete with priority, rule and action set, and reserved bits set
  key.src[7:0] = 8'h01;
  key.sport[7:0] = 8'hEE;
  build_acl(beats, OP_ACL_DEL, 16'h5104, 4'd3, key, mask, 16'hFFFF, 16'hFFFF, 4'hF);
  beats[0][47:41]  = '1;
  beats[0][87:84]  = '1;
  beats[0][127:102] = '1;
  beats[3][55:53]  = '1;
  beats[3][63:61]  = '1;
  beats[3][127:67] = '1;
  send_raw(beats);
  expect_status(last_seq(), ST_OK, "ACL stage delete with unused fields and reserved bits set");
  acl_commit();
  wait_commands();
  probe.sport = 16'h1200;
  expect_acl(probe, 0, 0, 0);
  stream_stop = 1'b1;
  drain();
  check_route_counts();
  check_acl_counts();
  seq = last_seq();
  $display("regs_cmd_reserved: %0d commands", seq);
endtask

// ACL rule counts per version, also while cleanup runs after a commit
static task automatic test_regs_acl_counts();
  acl_key_t rules[$];
  acl_mask_t masks[4];
  bit [31:0] status;
  bit [31:0] counts[2];
  int cleanup_reads;
  int wrong_reads;

  start();
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_lookup.load_percent = 80;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none
  for (int tuple = 0; tuple < 4; tuple++)
    masks[tuple] = make_mask(1, 8 + 4 * tuple, 24, 0, 16, 1, 0);
  for (int i = 0; i < 160; i++) rules.push_back(random_v4_key());

  // Staged rules count in version 1 only
  foreach (rules[i])
  acl_stage(.tuple(i % 4), .key(rules[i]), .mask(masks[i%4]), .prio(16'($urandom())),
            .rule(16'(16'h0400 + i)), .action(4'($urandom())));
  wait_commands();
  check_acl_counts();
  reg_expect(REG_ACL_V0, 0, "ACL_V0 with rules staged");
  reg_expect(REG_ACL_V1, 160, "ACL_V1 with rules staged");

  // Each commit leaves both versions holding the committed rules
  for (int round = 0; round < 2; round++) begin
    int expected;
    if (round == 1)
      for (int i = 0; i < 40; i++)
      acl_stage_del(.tuple(i % 4), .key(rules[i]), .mask(masks[i%4]));
    expected = (round == 0) ? 160 : 120;
    acl_commit();
    wait_commands();
    cleanup_reads = 0;
    wrong_reads = 0;
    do begin
      reg_read(REG_STATUS, status);
      if (!status[4]) break;
      reg_read(REG_ACL_V0, counts[0]);
      reg_read(REG_ACL_V1, counts[1]);
      cleanup_reads++;
      if (counts[0] != expected || counts[1] != expected) begin
        if (wrong_reads == 0)
          fail($sformatf(
               "ACL_V0 %0d and ACL_V1 %0d during the cleanup of commit %0d, both should be %0d",
               counts[0],
               counts[1],
               round,
               expected
               ));
        wrong_reads++;
      end
    end while (cleanup_reads < 10000);
    $display("regs_acl_counts: commit %0d, %0d of %0d count reads wrong while cleanup ran", round,
             wrong_reads, cleanup_reads);
    check_acl_counts();
    check_equal("model rules in version 0", acl_live_count(0), expected);
    check_equal("model rules in version 1", acl_live_count(1), expected);
  end
  stream_stop = 1'b1;
  drain();
endtask
