// Top-level tests, selected with +TEST=<name>
// Tests pass int values into narrow fields and ignore unused bits of helper results, which is intended
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module brl_tests;
  import brl_ref_pkg::*;

  string test_name;
  int seed;
  int local_errors;
  bit stream_stop;
  bit [15:0] directed_tag;
  bit test_selected;
  bit test_claimed;
  real cpu_start;
  real wall_start;

  acl_key_t route_probes[$];
  int route_probe_len[$];
  acl_key_t acl_probes[$];

  // Command server queue
  typedef struct packed {
    bit [7:0]   opcode;
    bit [11:0]  vrf;
    bit         fam;
    int         len;
    bit [127:0] pfx;
    bit [19:0]  nh;
    int         tuple;
    acl_key_t   key;
    acl_mask_t  mask;
    bit [15:0]  prio;
    bit [15:0]  rule;
    bit [3:0]   action;
    int         beats;
  } command_request_t;

  command_request_t command_requests[$];
  bit [127:0] raw_beats[$];
  int commands_queued;
  int commands_served;
  int commands_last_seq;

  // Long test state
  typedef struct {
    bit [11:0]  vrf;
    bit         fam;
    int         len;
    bit [127:0] pfx;
    bit [19:0]  nh;
  } table_route_t;

  typedef struct packed {
    bit [15:0] tag;
    bit        route_hit;
    bit [19:0] nh;
    bit [7:0]  len;
    bit        acl_hit;
    bit [15:0] rule;
    bit [3:0]  action;
  } seen_result_t;

  bit [11:0] table_vrfs[8];
  bit [127:0] v4_blocks[8][32];
  bit [127:0] v6_blocks[8][32];
  bit route_used[route_key_t];
  table_route_t table_routes[$];
  bit acl_used[acl_id_t];

  int thin_period;
  bit capture_on;
  seen_result_t captured[$];
  acl_key_t probe_keys[$];
  seen_result_t probe_expected[$];

  // Helpers and tests are static methods, because Verilator inlines every module task and
  // function at each call site and the test program then grows past what the compiler handles
  // in a few minutes. A class method is compiled once.
  class test_program;

  // Reporting
  static function automatic void fail(string message);
    local_errors++;
    brl_tb.u_sb.fail(message);
  endfunction

  // A draw that finds no candidate spins without simulation time passing, so
  // the cycle watchdog never fires. We end the test after a million draws in
  // one time step instead.
  static longint draw_time = -1;
  static int draw_count = 0;

  static function automatic void draw_check(string where);
    if ($time != draw_time) begin
      draw_time  = $time;
      draw_count = 0;
    end
    draw_count++;
    if (draw_count > 1_000_000) begin
      $display("%s: no candidate found in %0d draws", where, draw_count);
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  static function automatic void check_equal(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  // Address helpers
  static function automatic bit [127:0] v4(bit [7:0] a, bit [7:0] b, bit [7:0] c, bit [7:0] d);
    return {96'b0, a, b, c, d};
  endfunction

  static function automatic bit [127:0] random_addr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Keeps the prefix bits of addr and randomizes the rest
  static function automatic bit [127:0] inside_prefix(bit fam, bit [127:0] addr, int len);
    bit [127:0] keep;
    bit [127:0] noise;
    noise = random_addr();
    if (fam) begin
      keep = addr_mask(len);
      return (addr & keep) | (noise & ~keep);
    end
    keep = addr_mask(len) >> 96;
    return {noise[127:32], (addr[31:0] & keep[31:0]) | (noise[31:0] & ~keep[31:0])};
  endfunction

  static function automatic int realistic_len(bit fam);
    int pick;
    pick = $urandom_range(99);
    if (!fam) begin
      if (pick < 50) return 24;
      if (pick < 80) return $urandom_range(23, 16);
      if (pick < 86) return $urandom_range(15, 8);
      if (pick < 99) return $urandom_range(32, 25);
      return $urandom_range(7, 0);
    end
    if (pick < 40) return 48;
    if (pick < 60) return $urandom_range(47, 32);
    if (pick < 85) return $urandom_range(64, 49);
    if (pick < 97) return 128;
    return $urandom_range(31, 0);
  endfunction

  static task automatic command_server();
    forever begin
      command_request_t request;
      bit [127:0] beats[$];
      int seq;
      wait (command_requests.size() != 0);
      request = command_requests[0];
      case (request.opcode)
        OP_ROUTE_ADD: begin
          brl_tb.u_cmd.route_add(.vrf(request.vrf), .pfx(request.pfx), .len(request.len),
                                 .nh(request.nh), .fam(request.fam), .seq(seq));
          add_route_probe(request.vrf, request.fam, request.pfx, request.len);
        end
        OP_ROUTE_DEL:
        brl_tb.u_cmd.route_del(.vrf(request.vrf), .pfx(request.pfx), .len(request.len),
                               .fam(request.fam), .seq(seq));
        OP_ACL_ADD: begin
          brl_tb.u_cmd.acl_stage(.tuple(request.tuple), .key(request.key), .mask(request.mask),
                                 .prio(request.prio), .rule(request.rule), .action(request.action),
                                 .seq(seq));
          acl_probes.push_back(request.key);
        end
        OP_ACL_DEL:
        brl_tb.u_cmd.acl_stage_del(.tuple(request.tuple), .key(request.key), .mask(request.mask),
                                   .seq(seq));
        OP_ACL_COMMIT: brl_tb.u_cmd.acl_commit(.seq(seq));
        default: begin
          repeat (request.beats) beats.push_back(raw_beats.pop_front());
          brl_tb.u_cmd.send(beats, seq);
        end
      endcase

      // A packet cut by a reset has no number and leaves the last one standing
      if (seq != 0) commands_last_seq = seq;
      void'(command_requests.pop_front());
      commands_served++;
    end
  endtask

  static task automatic queue_command(input command_request_t request);
    int ticket;
    command_requests.push_back(request);
    commands_queued++;
    ticket = commands_queued;
    wait (commands_served >= ticket);
  endtask

  static task automatic route_add(input bit [11:0] vrf, input bit [127:0] pfx, input int len,
                           input bit [19:0] nh, input bit fam = V4);
    command_request_t request;
    request = '0;
    request.opcode = OP_ROUTE_ADD;
    request.vrf = vrf;
    request.pfx = pfx;
    request.len = len;
    request.nh = nh;
    request.fam = fam;
    queue_command(request);
  endtask

  static task automatic route_del(input bit [11:0] vrf, input bit [127:0] pfx, input int len,
                           input bit fam = V4);
    command_request_t request;
    request = '0;
    request.opcode = OP_ROUTE_DEL;
    request.vrf = vrf;
    request.pfx = pfx;
    request.len = len;
    request.fam = fam;
    queue_command(request);
  endtask

  static task automatic acl_stage(input int tuple, input acl_key_t key, input acl_mask_t mask,
                           input bit [15:0] prio, input bit [15:0] rule, input bit [3:0] action);
    command_request_t request;
    request = '0;
    request.opcode = OP_ACL_ADD;
    request.tuple = tuple;
    request.key = key;
    request.mask = mask;
    request.prio = prio;
    request.rule = rule;
    request.action = action;
    queue_command(request);
  endtask

  static task automatic acl_stage_del(input int tuple, input acl_key_t key, input acl_mask_t mask);
    command_request_t request;
    request = '0;
    request.opcode = OP_ACL_DEL;
    request.tuple = tuple;
    request.key = key;
    request.mask = mask;
    queue_command(request);
  endtask

  static task automatic acl_commit();
    command_request_t request;
    request = '0;
    request.opcode = OP_ACL_COMMIT;
    queue_command(request);
  endtask

  // Opcode zero in the request means the beats wait in raw_beats
  static task automatic send_raw(input bit [127:0] beats[$]);
    command_request_t request;
    request = '0;
    request.beats = beats.size();
    foreach (beats[i]) raw_beats.push_back(beats[i]);
    queue_command(request);
  endtask

  static task automatic lookup_key(input acl_key_t key, input int tag = -1);
    int ticket;
    ticket = brl_tb.u_lookup.post(key, tag);
    wait (brl_tb.u_lookup.served >= ticket);
  endtask

  static task automatic lookup(input bit [11:0] vrf, input bit fam, input bit [127:0] dst,
                        input bit [127:0] src = '0, input bit [15:0] sport = '0,
                        input bit [15:0] dport = '0, input bit [7:0] proto = '0,
                        input bit [5:0] dscp = '0, input int tag = -1);
    acl_key_t key;
    key.vrf = vrf;
    key.fam = fam;
    key.dst = dst;
    key.src = src;
    key.sport = sport;
    key.dport = dport;
    key.proto = proto;
    key.dscp = dscp;
    lookup_key(key, tag);
  endtask

  static function automatic void add_route_probe(bit [11:0] vrf, bit fam, bit [127:0] pfx, int len);
    acl_key_t key;
    key = '0;
    key.vrf = vrf;
    key.fam = fam;
    key.dst = pfx;
    route_probes.push_back(key);
    route_probe_len.push_back(len);
    if (route_probes.size() > 4096) begin
      void'(route_probes.pop_front());
      void'(route_probe_len.pop_front());
    end
  endfunction

  // Registers
  static task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    brl_tb.u_axil.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read of 0x%03h answered %0d", addr, resp));
  endtask

  static task automatic reg_expect(input bit [11:0] addr, input bit [31:0] expected, input string name);
    bit [31:0] data;
    reg_read(addr, data);
    check_equal(name, data, expected);
  endtask

  static task automatic reg_write(input bit [11:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    bit [1:0] expected;
    expected = (addr == REG_CONTROL) ? 2'b00 : 2'b10;

    // The scoreboard takes the new action from the start of the write and the old one until
    // its response, because a lookup in flight across the write may see either
    if (addr == REG_CONTROL && strb[0]) begin
      brl_tb.u_sb.default_history.push_back(data[3:0]);
      brl_tb.u_sb.default_write_open = 1'b1;
      brl_tb.u_sb.default_action = data[3:0];
    end
    brl_tb.u_axil.write(addr, data, resp, strb);
    brl_tb.u_sb.default_write_open = 1'b0;
    if (resp != expected)
      fail($sformatf("write of 0x%03h answered %0d, expected %0d", addr, resp, expected));
    if (addr == REG_CONTROL && strb[0]) brl_tb.u_sb.default_action = data[3:0];
    if (addr == REG_CONTROL && strb[1] && data[8]) model_clear_counters();
  endtask

  // Start, drain and end
  static task automatic wait_init();
    bit [31:0] status;
    int polls;
    polls = 0;
    do begin
      repeat (16) @(posedge brl_tb.clk);
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 2000);
    if (!status[0]) fail($sformatf("STATUS.init_done never set, STATUS 0x%08h", status));
  endtask

  static task automatic start();
    brl_tb.reset_pulse(8);
    wait_init();
  endtask

  // Counts the scoreboard updates at an edge are compared only with counts that the driver
  // updated at the same edge or before, so that either order of the two blocks gives the
  // same answer, at worst one clock later.
  static task automatic wait_commands();
    while (brl_tb.u_sb.completed_seq < commands_last_seq || command_requests.size() != 0)
      @(posedge brl_tb.clk);
  endtask

  static task automatic drain();
    wait_commands();
    while (brl_tb.u_lookup.pending.size() != 0 ||
           brl_tb.u_sb.lookups_accepted < brl_tb.u_lookup.accepted ||
           brl_tb.u_sb.waiting.size() != 0 || brl_tb.u_sb.checks.size() != 0)
      @(posedge brl_tb.clk);
    repeat (4) @(posedge brl_tb.clk);
  endtask

  // Sequence number of the last command the server sent, as the driver numbered it
  static function automatic int last_seq();
    return commands_last_seq;
  endfunction

  static task automatic expect_status(input int seq, input bit [3:0] status, input string what);
    while (brl_tb.u_sb.completed_seq < seq) @(posedge brl_tb.clk);
    if (!brl_tb.u_sb.status_of_seq.exists(seq)) fail($sformatf("%s: no completion", what));
    else check_equal({what, " status"}, brl_tb.u_sb.status_of_seq[seq], status);
  endtask

  // Directed lookup with a hand-written expectation on top of the scoreboard
  static task automatic expect_route(input bit [11:0] vrf, input bit fam, input bit [127:0] dst,
                              input bit hit, input bit [19:0] nh, input int len);
    bit [15:0] tag;
    directed_tag++;
    tag = {1'b1, directed_tag[14:0]};
    brl_tb.u_sb.result_of_tag.delete(tag);
    lookup(.vrf(vrf), .fam(fam), .dst(dst), .tag(tag));
    while (!brl_tb.u_sb.result_of_tag.exists(tag)) @(posedge brl_tb.clk);
    if (brl_tb.u_sb.result_of_tag[tag].route.route_hit != hit ||
        brl_tb.u_sb.result_of_tag[tag].route.nh != nh ||
        brl_tb.u_sb.result_of_tag[tag].route.len != 8'(len))
      fail($sformatf(
           "lookup vrf %0d fam %0d dst %032h: route %0d/0x%05h/%0d, expected %0d/0x%05h/%0d",
           vrf,
           fam,
           dst,
           brl_tb.u_sb.result_of_tag[tag].route.route_hit,
           brl_tb.u_sb.result_of_tag[tag].route.nh,
           brl_tb.u_sb.result_of_tag[tag].route.len,
           hit,
           nh,
           len
           ));
  endtask

  static task automatic expect_acl(input acl_key_t key, input bit hit, input bit [15:0] rule,
                            input bit [3:0] action);
    bit [15:0] tag;
    directed_tag++;
    tag = {1'b1, directed_tag[14:0]};
    brl_tb.u_sb.result_of_tag.delete(tag);
    lookup_key(key, tag);
    while (!brl_tb.u_sb.result_of_tag.exists(tag)) @(posedge brl_tb.clk);
    if (brl_tb.u_sb.result_of_tag[tag].acl.acl_hit != hit ||
        brl_tb.u_sb.result_of_tag[tag].acl.rule != rule ||
        brl_tb.u_sb.result_of_tag[tag].acl.action != action)
      fail($sformatf(
           "acl lookup tag 0x%04h: %0d/0x%04h/%0d, expected %0d/0x%04h/%0d",
           tag,
           brl_tb.u_sb.result_of_tag[tag].acl.acl_hit,
           brl_tb.u_sb.result_of_tag[tag].acl.rule,
           brl_tb.u_sb.result_of_tag[tag].acl.action,
           hit,
           rule,
           action
           ));
  endtask

  // Background lookups near the prefixes and rules in use
  static task automatic lookup_stream();
    while (!stream_stop) begin
      int pick;
      acl_key_t key;
      if (brl_tb.u_lookup.pending.size() >= 2) begin
        @(posedge brl_tb.clk);
        continue;
      end
      pick = $urandom_range(99);
      if (acl_probes.size() != 0 && (pick < 40 || route_probes.size() == 0)) begin
        key = acl_probes[$urandom_range(acl_probes.size()-1)];
        if ($urandom_range(3) == 0) key.sport = 16'($urandom());
        if ($urandom_range(3) == 0) key.dst[7:0] = 8'($urandom());
        if ($urandom_range(7) == 0) key.vrf = 12'($urandom_range(NUM_VRF - 1));
      end else if (route_probes.size() != 0) begin
        int index;
        index = $urandom_range(route_probes.size() - 1);
        key = route_probes[index];
        key.dst = inside_prefix(key.fam, key.dst, route_probe_len[index] + $urandom_range(8));
        key.src = random_addr();
      end else begin
        key = '0;
        key.vrf = 12'($urandom_range(7));
        key.fam = 1'($urandom());
        key.dst = random_addr();
      end
      if ($urandom_range(199) == 0) key.vrf = 12'(NUM_VRF + $urandom_range(4095 - NUM_VRF));
      void'(brl_tb.u_lookup.post(key));
    end
  endtask

  // Processor time of this simulation from the host, for the speed line. Fields 14 and 15 of
  // /proc/self/stat are user and system time in clock ticks of 10 ms.
  static function automatic real cpu_seconds();
    int fd;
    int fields;
    int number;
    string text;
    longint user_ticks;
    longint system_ticks;
    fd = $fopen("/proc/self/stat", "r");
    if (fd == 0) return 0.0;
    fields = $fscanf(fd, "%d %s %s", number, text, text);
    for (int i = 4; i <= 13; i++) fields += $fscanf(fd, "%d", number);
    fields += $fscanf(fd, "%d %d", user_ticks, system_ticks);
    $fclose(fd);
    return (fields == 15) ? real'(user_ticks + system_ticks) / 100.0 : 0.0;
  endfunction

  // Seconds since boot from the host, for the wall-clock time of the run
  static function automatic real wall_seconds();
    int fd;
    real uptime;
    fd = $fopen("/proc/uptime", "r");
    if (fd == 0) return 0.0;
    if ($fscanf(fd, "%f", uptime) != 1) uptime = 0.0;
    $fclose(fd);
    return uptime;
  endfunction

  static task automatic finish();
    real cpu;
    real wall;
    drain();
    $display("summary: %0d lookups, %0d results checked, %0d commands, %0d table full",
             brl_tb.u_sb.lookups_accepted, brl_tb.u_sb.results_checked, brl_tb.u_sb.completed_seq,
             brl_tb.u_sb.full_count);
    if (brl_tb.u_sb.results_unchecked != 0)
      $display("summary: %0d results not compared with the model, by sampling",
               brl_tb.u_sb.results_unchecked);
    $display("model: %0d ACL answers by a scan of every rule, %0d rule compares", acl_scans,
             acl_rules_compared);
    if (brl_tb.u_sb.latency_samples != 0)
      $display(
          "latency: %0d to %0d clocks over %0d unobstructed lookups",
          brl_tb.u_sb.latency_min,
          brl_tb.u_sb.latency_max,
          brl_tb.u_sb.latency_samples
      );
    cpu  = cpu_seconds() - cpu_start;
    wall = wall_seconds() - wall_start;
    $display(
        "speed: %0d clocks in %.1f s of processor time and %.1f s of wall time, %0d clocks per second",
        brl_tb.u_sb.cycle, cpu, wall, (cpu > 0.0) ? longint'(real'(brl_tb.u_sb.cycle) / cpu) : 0);
    if (brl_tb.u_sb.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("reason: %0d errors, first one printed above", brl_tb.u_sb.errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  `include "brl_tests_perf.svh"
  `include "brl_tests_route.svh"
  `include "brl_tests_acl.svh"
  `include "brl_tests_port.svh"
  `include "brl_tests_port2.svh"
  `include "brl_tests_profile.svh"
  `include "brl_tests_race.svh"
  `include "brl_tests_race2.svh"
  `include "brl_tests_hazard.svh"
  `include "brl_tests_regs.svh"
  `include "brl_tests_order.svh"
  `include "brl_tests_stage.svh"
  `include "brl_tests_meet.svh"
  `include "brl_tests_vrf.svh"

  endclass

  // Probe results in order
  always @(posedge brl_tb.clk) begin
    if (capture_on && brl_tb.res_valid && brl_tb.res_ready) begin
      seen_result_t result;
      result.tag = brl_tb.res_tag;
      result.route_hit = brl_tb.res_route_hit;
      result.nh = brl_tb.res_nh;
      result.len = brl_tb.res_len;
      result.acl_hit = brl_tb.res_acl_hit;
      result.rule = brl_tb.res_rule;
      result.action = brl_tb.res_action;
      captured.push_back(result);
    end
  end

  // Dispatch
  initial begin
    local_errors = 0;
    stream_stop = 1'b0;
    commands_queued = 0;
    commands_served = 0;
    commands_last_seq = 0;
    directed_tag = '0;
    seed = 1;
    cpu_start = test_program::cpu_seconds();
    wall_start = test_program::wall_seconds();
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    fork
      test_program::command_server();
    join_none
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "init_regs";
    $display("test %s seed %0d build %s", test_name, seed, LARGE_BUILD ? "large" : "small");
    test_selected = 1'b1;
    #1;
    if (!test_claimed) begin
      $display("reason: unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
  end

  // One process per test
`define BRL_TEST(name) \
  initial begin \
    wait (test_selected); \
    if (test_name == `"name`") begin \
      test_claimed = 1'b1; \
      process::self().srandom(seed); \
      test_program::test_``name(); \
      test_program::finish(); \
    end \
  end

  `BRL_TEST(init_regs)
  `BRL_TEST(route_directed)
  `BRL_TEST(route_delete_corner)
  `BRL_TEST(route_full_node)
  `BRL_TEST(route_grow_race)
  `BRL_TEST(v4_v6_host_alias)
  `BRL_TEST(route_random)
  `BRL_TEST(acl_basic)
  `BRL_TEST(acl_fill)
  `BRL_TEST(acl_commit_behind_stage)
  `BRL_TEST(cmd_errors)
  `BRL_TEST(latency_throughput)
  `BRL_TEST(reset_traffic)
  `BRL_TEST(perf_route)
  `BRL_TEST(perf_acl)
  `BRL_TEST(perf_route_mix)
  `BRL_TEST(perf_acl_load)
  `BRL_TEST(cap_host)
  `BRL_TEST(cap_acl)
  `BRL_TEST(cap_v6_48)
  `BRL_TEST(route_flap)
  `BRL_TEST(rotated_fill)
  `BRL_TEST(route_churn)
  `BRL_TEST(cap_routes)
  `BRL_TEST(level_profile)
  `BRL_TEST(axil_timing)
  `BRL_TEST(reg_reads_busy)
  `BRL_TEST(cpl_backlog)
  `BRL_TEST(cmd_long_packets)
  `BRL_TEST(result_credits)
  `BRL_TEST(lookup_fields)
  `BRL_TEST(cpl_all_codes)
  `BRL_TEST(reset_ports)
  `BRL_TEST(init_ready_edge)
  `BRL_TEST(cmd_tags)
  `BRL_TEST(counter_clear_edge)
  `BRL_TEST(malformed_clear_edge)
  `BRL_TEST(race_route_flap)
  `BRL_TEST(race_route_collapse)
  `BRL_TEST(race_host_trie)
  `BRL_TEST(race_host_moves)
  `BRL_TEST(race_acl_stash)
  `BRL_TEST(race_acl_versions)
  `BRL_TEST(race_acl_tie)
  `BRL_TEST(race_vrf)
  `BRL_TEST(race_acl_swap)
  `BRL_TEST(race_route_oom)
  `BRL_TEST(race_mixed)
  `BRL_TEST(race_reset_mid)
  `BRL_TEST(race_default_action)
  `BRL_TEST(race_acl_sweep)
  `BRL_TEST(race_acl_chain)
  `BRL_TEST(hazard_route_copy)
  `BRL_TEST(hazard_host_moves)
  `BRL_TEST(hazard_acl_moves)
  `BRL_TEST(regs_unaligned)
  `BRL_TEST(regs_status_busy)
  `BRL_TEST(regs_reset_values)
  `BRL_TEST(regs_counter_scope)
  `BRL_TEST(regs_cmd_reserved)
  `BRL_TEST(regs_acl_counts)
  `BRL_TEST(order_flight_edges)
  `BRL_TEST(order_route_depth)
  `BRL_TEST(order_acl_batch)
  `BRL_TEST(order_commit_in_chain)
  `BRL_TEST(order_registers)
  `BRL_TEST(stage_deep_copy)
  `BRL_TEST(meet_host_moved)
  `BRL_TEST(meet_mask_change)
  `BRL_TEST(meet_bad_commit)
  `BRL_TEST(meet_read_clear)
  `BRL_TEST(meet_delete_reserve)
  `BRL_TEST(meet_cleanup_wait)
  `BRL_TEST(vrf_fill)

`undef BRL_TEST

endmodule
