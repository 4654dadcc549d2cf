// Unit testbench for brl_key and brl_slot_arb with a fixed-delay stand-in pipe
module tb_keyarb;
  import brl_pkg::*;

  // verilator lint_off UNUSEDSIGNAL
  // The helpers below read only the fields they check.

  localparam int NUM_CLIENTS = 20 + 2 * NUM_TUPLES;
  localparam int NUM_BANKS = 21;
  localparam int CLIENT_ROOT = 0;
  localparam int CLIENT_LPMUPD_NODE = 1;
  localparam int CLIENT_LPMUPD_RES = 17;
  localparam int CLIENT_HOST = 18;
  localparam int CLIENT_ACL = 20;
  localparam int BANK_RES = 17;
  localparam int BANK_HOST = 18;
  localparam int BANK_ACL = 20;
  localparam int MAX_WAIT = 200;
  localparam int MAX_CYCLES = 200_000;
  localparam int WIDE_W = 2048;
  localparam int EXPECTED_LATENCY = brl_ref_pkg::LOOKUP_LATENCY;

  typedef enum int {
    MODE_RANDOM,
    MODE_FULL_RATE,
    MODE_SATURATE,
    MODE_BACKPRESSURE,
    MODE_DRAIN
  } mode_e;

  typedef struct {
    intake_t expected;
    int      accept_cycle;
  } pending_t;

  logic                               clk;
  logic                               rst_n;

  // Stimulus settings
  mode_e                              mode;
  bit                                 hold_requests;
  int                                 request_percent;
  int                                 ready_percent;
  int                                 update_percent;
  int                                 walk_percent;
  bit                                 all_banks_busy;
  int                                 only_client;

  // DUT connections
  logic                               req_valid;
  logic                               req_ready;
  lookup_req_t                        req_request;
  logic                               res_valid;
  logic                               res_ready;
  result_t                            res_result;
  logic                               init_done;
  logic                               aclupd_version;
  logic                               arb_key_bubble;
  logic                               key_arb_intake_busy;
  logic                               lpmupd_key_walk_valid;
  walk_req_t                          lpmupd_key_walk;
  logic                               key_lpmupd_walk_ready;
  intake_t                            key_pipe_intake;
  logic                               pipe_key_result_valid;
  result_t                            pipe_key_result;
  logic                               key_cmd_lookup_strobe;
  logic                               key_cmd_walk_strobe;
  logic                               arb_cmd_bubble_strobe;

  logic                               pipe_arb_root_use;
  logic        [ NUM_LEVELS-1:0]      pipe_arb_node_use;
  logic                               pipe_arb_res_use;
  logic        [  HOST_WAYS-1:0]      pipe_arb_host_use;
  logic                               probe_arb_acl_use;

  logic                               lpmupd_arb_root_valid;
  root_acc_t                          lpmupd_arb_root;
  logic                               arb_lpmupd_root_grant;
  logic        [ NUM_LEVELS-1:0]      lpmupd_arb_node_valid;
  node_acc_t   [ NUM_LEVELS-1:0]      lpmupd_arb_node;
  logic        [ NUM_LEVELS-1:0]      arb_lpmupd_node_grant;
  logic                               lpmupd_arb_res_valid;
  res_acc_t                           lpmupd_arb_res;
  logic                               arb_lpmupd_res_grant;
  logic        [  HOST_WAYS-1:0]      lpmupd_arb_host_valid;
  host_acc_t   [  HOST_WAYS-1:0]      lpmupd_arb_host;
  logic        [  HOST_WAYS-1:0]      arb_lpmupd_host_grant;
  logic        [ NUM_TUPLES-1:0][1:0] aclupd_arb_valid;
  acl_acc_t    [ NUM_TUPLES-1:0][1:0] aclupd_arb_acc;
  logic        [ NUM_TUPLES-1:0][1:0] arb_aclupd_grant;
  logic                               arb_pipe_root_valid;
  logic        [ NUM_LEVELS-1:0]      arb_pipe_node_valid;
  logic                               arb_pipe_res_valid;
  logic        [  HOST_WAYS-1:0]      arb_pipe_host_valid;
  logic        [ NUM_TUPLES-1:0][1:0] arb_probe_acl_valid;

  // Update clients, flattened
  logic        [NUM_CLIENTS-1:0]      client_valid;
  logic        [     WIDE_W-1:0]      client_data           [NUM_CLIENTS];
  logic        [NUM_CLIENTS-1:0]      client_grant;
  int                                 client_bank           [NUM_CLIENTS];
  int                                 client_wait           [NUM_CLIENTS];
  int                                 client_grants         [NUM_CLIENTS];
  logic        [  NUM_BANKS-1:0]      bank_use;
  logic        [  NUM_BANKS-1:0]      bank_out_valid;
  logic        [     WIDE_W-1:0]      bank_out_data         [  NUM_BANKS];

  // Scoreboard and counters
  pending_t                           pending               [          $];
  int                                 cycle;
  int                                 mode_start;
  logic                               lookup_accept_q;
  logic                               walk_accept_q;
  int                                 errors;
  int                                 lookups_accepted;
  int                                 results_taken;
  int                                 walks_accepted;
  int                                 bubbles_seen;
  int                                 credit_stalls;
  int                                 max_wait_seen;
  int                                 run_length;
  logic                               bubble_expected;
  logic                               init_done_seen;
  logic                               run_seen;
  logic                               walk_check;
  walk_req_t                          walk_sent;
  logic        [           31:0]      accept_history;
  logic        [           31:0]      result_history;
  int                                 outstanding;
  int                                 window_accepts;
  int                                 window_results;
  int                                 window_cycles;
  int                                 lookup_strobes;
  int                                 walk_strobes;
  int                                 walk_busy;

  // Stand-in pipe
  typedef struct packed {
    intake_t    intake;
    logic [4:0] depth;
  } stage_t;

  stage_t stage_q[1:PIPE_DEPTH];

  brl_key u_key (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_valid            (req_valid),
      .req_ready            (req_ready),
      .req_request          (req_request),
      .res_valid            (res_valid),
      .res_ready            (res_ready),
      .res_result           (res_result),
      .init_done            (init_done),
      .aclupd_version       (aclupd_version),
      .arb_key_bubble       (arb_key_bubble),
      .key_arb_intake_busy  (key_arb_intake_busy),
      .lpmupd_key_walk_valid(lpmupd_key_walk_valid),
      .lpmupd_key_walk      (lpmupd_key_walk),
      .key_lpmupd_walk_ready(key_lpmupd_walk_ready),
      .key_pipe_intake      (key_pipe_intake),
      .pipe_key_result_valid(pipe_key_result_valid),
      .pipe_key_result      (pipe_key_result),
      .key_cmd_lookup_strobe(key_cmd_lookup_strobe),
      .key_cmd_walk_strobe  (key_cmd_walk_strobe)
  );

  brl_slot_arb u_slot_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .key_arb_intake_busy  (key_arb_intake_busy),
      .lpmupd_walk_pending  (lpmupd_key_walk_valid),
      .arb_key_bubble       (arb_key_bubble),
      .arb_cmd_bubble_strobe(arb_cmd_bubble_strobe),
      .pipe_arb_root_use    (pipe_arb_root_use),
      .pipe_arb_node_use    (pipe_arb_node_use),
      .pipe_arb_res_use     (pipe_arb_res_use),
      .pipe_arb_host_use    (pipe_arb_host_use),
      .probe_arb_acl_use    (probe_arb_acl_use),
      .lpmupd_arb_root_valid(lpmupd_arb_root_valid),
      .arb_lpmupd_root_grant(arb_lpmupd_root_grant),
      .lpmupd_arb_node_valid(lpmupd_arb_node_valid),
      .arb_lpmupd_node_grant(arb_lpmupd_node_grant),
      .lpmupd_arb_res_valid (lpmupd_arb_res_valid),
      .arb_lpmupd_res_grant (arb_lpmupd_res_grant),
      .lpmupd_arb_host_valid(lpmupd_arb_host_valid),
      .arb_lpmupd_host_grant(arb_lpmupd_host_grant),
      .aclupd_arb_valid     (aclupd_arb_valid),
      .arb_aclupd_grant     (arb_aclupd_grant),
      .arb_pipe_root_valid  (arb_pipe_root_valid),
      .arb_pipe_node_valid  (arb_pipe_node_valid),
      .arb_pipe_res_valid   (arb_pipe_res_valid),
      .arb_pipe_host_valid  (arb_pipe_host_valid),
      .arb_probe_acl_valid  (arb_probe_acl_valid)
  );

  // Helpers and tests are static methods of a class, because Verilator inlines a module task
  // at every call site and the program then takes many minutes to compile. A class method is
  // compiled once.
  /* verilator lint_off DECLFILENAME */
  class test_program;

    // Helpers
    static function automatic bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    static function automatic logic [WIDE_W-1:0] random_wide();
      logic [WIDE_W-1:0] value;
      for (int i = 0; i < WIDE_W / 32; i++) value[32*i+:32] = $urandom;
      return value;
    endfunction

    static function automatic void fail(string message);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    // Reference intake for a lookup
    static function automatic int client_width(int client);
      if (client == CLIENT_ROOT) return $bits(root_acc_t);
      if (client < CLIENT_LPMUPD_RES) return $bits(node_acc_t);
      if (client < CLIENT_HOST) return $bits(res_acc_t);
      if (client < CLIENT_ACL) return $bits(host_acc_t);
      return $bits(acl_acc_t);
    endfunction

    static function automatic logic [WIDE_W-1:0] random_access(int client);
      logic [WIDE_W-1:0] value;
      value = random_wide();
      for (int i = client_width(client); i < WIDE_W; i++) value[i] = 1'b0;
      return value;
    endfunction

    static function automatic intake_t expected_intake(lookup_req_t request, logic version);
      intake_t value;
      value = '0;
      value.lookup = 1'b1;
      value.req = request;
      if (request.fam == FAM_V4) begin
        value.req.dst = {request.dst[31:0], 96'b0};
        value.req.src = {request.src[31:0], 96'b0};
      end
      value.version = version;
      value.vrf_err = int'(request.vrf) >= NUM_VRF;
      return value;
    endfunction

    static function automatic lookup_req_t random_request();
      lookup_req_t request;
      logic [WIDE_W-1:0] bits;
      bits = random_wide();
      request = bits[$bits(lookup_req_t)-1:0];
      if (mode == MODE_SATURATE) begin
        request.fam = FAM_V6;
        request.vrf = VRF_W'($urandom_range(NUM_VRF - 1));
      end else if (chance(80)) begin
        request.vrf = VRF_W'($urandom_range(NUM_VRF - 1));
      end
      return request;
    endfunction

    static function automatic walk_req_t random_walk();
      walk_req_t walk;
      logic [WIDE_W-1:0] bits;
      bits = random_wide();
      walk = bits[$bits(walk_req_t)-1:0];
      walk.vrf = VRF_W'($urandom_range(NUM_VRF - 1));
      walk.len = chance(10) ? 8'd128 : LEN_W'($urandom_range(64));
      return walk;
    endfunction

    static task automatic reset_model();
      if (req_ready || res_valid || key_lpmupd_walk_ready || arb_key_bubble || (|client_grant))
        fail("valid or ready high in reset");
      pending.delete();
      outstanding = 0;
      run_length = 0;
      bubble_expected = 1'b0;
      init_done_seen = 1'b0;
      run_seen = 1'b0;
      walk_check = 1'b0;
      lookup_accept_q = 1'b0;
      walk_accept_q = 1'b0;
      accept_history = '0;
      result_history = '0;
    endtask

    static task automatic check_cycle();
      logic lookup_accept;
      logic walk_accept;
      logic result_take;
      logic update_wait;
      int   grants;
      int   winner;

      lookup_accept = req_valid && req_ready;
      walk_accept   = lpmupd_key_walk_valid && key_lpmupd_walk_ready;
      result_take   = res_valid && res_ready;

      // Intake contents from the previous cycle
      if (walk_check) begin
        if (!key_pipe_intake.walk || key_pipe_intake.lookup
          || key_pipe_intake.req.vrf != walk_sent.vrf || key_pipe_intake.req.fam != walk_sent.fam
          || key_pipe_intake.req.dst != walk_sent.addr || key_pipe_intake.walk_len != walk_sent.len)
          fail("walk intake mismatch");
      end else if (key_pipe_intake.walk) begin
        fail("walk in intake without a walk handshake");
      end
      if (pending.size() > 0 && pending[$].accept_cycle == cycle - 1) begin
        intake_t want;
        want = pending[$].expected;
        if (!key_pipe_intake.lookup || key_pipe_intake.walk || key_pipe_intake.req != want.req
          || key_pipe_intake.version != want.version || key_pipe_intake.vrf_err != want.vrf_err)
          fail($sformatf("lookup intake mismatch for tag %h", want.req.tag));
      end else if (key_pipe_intake.lookup) begin
        fail("lookup in intake without a request handshake");
      end

      // Ready, walk ready and bubble against the reference
      if (arb_key_bubble !== bubble_expected) fail("forced bubble differs from the reference");
      if (req_ready !== (init_done_seen && !bubble_expected && outstanding < RESULT_FIFO_DEPTH))
        fail($sformatf("req_ready %b with %0d outstanding", req_ready, outstanding));
      if (key_lpmupd_walk_ready !== (run_seen && !lookup_accept)) fail("walk ready differs");
      if (init_done_seen && !arb_key_bubble && !req_ready) credit_stalls++;
      if (arb_key_bubble) bubbles_seen++;

      // Result order, contents and timing
      if (res_valid !== (pending.size() > 0 && cycle >= pending[0].accept_cycle + EXPECTED_LATENCY))
        fail("result valid at the wrong time");
      if (res_valid && pending.size() > 0) begin
        result_t want;
        want = pipe_answer(pending[0].expected);
        if (res_result != want)
          fail($sformatf("result mismatch: tag %h, expected tag %h", res_result.tag, want.tag));
      end
      if (result_take && pending.size() > 0) begin
        if ((mode == MODE_FULL_RATE || mode == MODE_SATURATE)
          && cycle - pending[0].accept_cycle != EXPECTED_LATENCY)
          fail($sformatf("latency %0d", cycle - pending[0].accept_cycle));
        void'(pending.pop_front());
        results_taken++;
      end

      // Bank arbitration
      update_wait = lpmupd_key_walk_valid;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        int   waiting;
        logic data_ok;
        grants  = 0;
        waiting = 0;
        winner  = -1;
        data_ok = 1'b1;
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          if (client_bank[client] != bank) continue;
          if (client_valid[client]) waiting++;
          if (client_grant[client]) begin
            grants++;
            winner = client;
            if (!client_valid[client] || bank_use[bank])
              fail($sformatf("bad grant to client %0d", client));
            if (bank != BANK_ACL && bank_out_data[bank] != client_data[client]) data_ok = 1'b0;
            client_grants[client]++;
            if (client_wait[client] > max_wait_seen) max_wait_seen = client_wait[client];
            if (mode == MODE_SATURATE && client_wait[client] > MAX_WAIT)
              fail($sformatf("client %0d waited %0d cycles", client, client_wait[client]));
          end else if (client_valid[client]) begin
            update_wait = 1'b1;
          end
        end
        if (!data_ok) fail($sformatf("granted access on bank %0d differs from the request", bank));
        if (bank != BANK_ACL && grants > 1) fail($sformatf("%0d grants on bank %0d", grants, bank));
        if (bank_out_valid[bank] !== (grants > 0)) fail($sformatf("bank %0d valid differs", bank));
        if (!bank_use[bank] && waiting > 0 && grants == 0)
          fail($sformatf("bank %0d left idle", bank));
      end
      for (int client = CLIENT_ACL; client < NUM_CLIENTS; client++) begin
        int tuple;
        int way;
        tuple = (client - CLIENT_ACL) / 2;
        way   = (client - CLIENT_ACL) % 2;
        if (arb_probe_acl_valid[tuple][way] !== client_grant[client]) fail("ACL valid differs");
      end

      // Throughput windows
      accept_history = {accept_history[30:0], lookup_accept};
      result_history = {result_history[30:0], result_take};
      if (mode == MODE_FULL_RATE && cycle - mode_start >= 64) begin
        window_cycles++;
        if (lookup_accept) window_accepts++;
        if (result_take) window_results++;
      end
      if (mode == MODE_SATURATE && cycle - mode_start >= 32 + EXPECTED_LATENCY) begin
        if ($countones(accept_history) < BUBBLE_PERIOD - 1)
          fail($sformatf("%0d lookups in 32 clocks", $countones(accept_history)));
        if ($countones(result_history) < BUBBLE_PERIOD - 1)
          fail($sformatf("%0d results in 32 clocks", $countones(result_history)));
      end

      // Strobes
      if (key_cmd_lookup_strobe) lookup_strobes++;
      if (key_cmd_walk_strobe) walk_strobes++;
      if (key_cmd_lookup_strobe !== lookup_accept_q || key_cmd_walk_strobe !== walk_accept_q)
        fail("intake strobes differ from the handshakes");
      lookup_accept_q = lookup_accept;
      walk_accept_q   = walk_accept;
      if (arb_cmd_bubble_strobe !== arb_key_bubble) fail("bubble strobe differs");

      // Next-state reference
      if (lookup_accept && walk_accept) fail("lookup and walk accepted together");
      if (lookup_accept) begin
        pending.push_back('{expected_intake(req_request, aclupd_version), cycle});
        lookups_accepted++;
      end
      walk_check = walk_accept;
      if (walk_accept) begin
        walk_sent = lpmupd_key_walk;
        walks_accepted++;
      end
      outstanding = outstanding + (lookup_accept ? 1 : 0) - (result_take ? 1 : 0);
      if (outstanding > RESULT_FIFO_DEPTH) fail("more results outstanding than the FIFO holds");
      bubble_expected = update_wait && lookup_accept && run_length >= BUBBLE_PERIOD - 2;
      run_length = lookup_accept ? run_length + 1 : 0;
      init_done_seen = init_done;
      run_seen = 1'b1;
    endtask

    // Sequence
    static task automatic set_mode(mode_e next);
      mode = MODE_DRAIN;
      all_banks_busy = 1'b0;
      hold_requests = 1'b1;
      update_percent = 0;
      walk_percent = 0;
      ready_percent = 100;
      while (pending.size() > 0 || req_valid || lpmupd_key_walk_valid || (|client_valid)) begin
        @(posedge clk);
      end
      repeat (PIPE_DEPTH + 2) @(posedge clk);
      mode = next;
      mode_start = cycle;
      hold_requests = 1'b0;
      all_banks_busy = 1'b0;
      unique case (next)
        MODE_RANDOM: begin
          request_percent = 20 + int'($urandom_range(75));
          ready_percent = 30 + int'($urandom_range(70));
          update_percent = int'($urandom_range(30));
          walk_percent = int'($urandom_range(20));
        end
        MODE_FULL_RATE: begin
          request_percent = 100;
          ready_percent   = 100;
        end
        MODE_SATURATE: begin
          request_percent = 100;
          ready_percent = 100;
          update_percent = 100;
          walk_percent = 5;
          all_banks_busy = 1'b1;
        end
        default: begin
          request_percent = 100;
          ready_percent = 5;
          update_percent = 10;
          walk_percent = 5;
        end
      endcase
    endtask

    static task automatic apply_reset(int cycles);
      @(negedge clk);
      rst_n = 1'b0;
      init_done = 1'b0;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
    endtask

    static task automatic run_mode(mode_e next, int cycles);
      set_mode(next);
      repeat (cycles) @(posedge clk);
    endtask

  endclass
  /* verilator lint_on DECLFILENAME */

  // Stand-in pipe answer, a fixed function of the intake
  function automatic result_t pipe_answer(intake_t intake);
    result_t value;
    value.tag       = intake.req.tag;
    value.route_hit = intake.req.fam ^ intake.req.dst[100];
    value.nh        = intake.req.dst[127:108] ^ intake.req.src[19:0];
    value.len       = {intake.req.vrf[3:0], intake.req.dst[99:96]};
    value.acl_hit   = intake.version;
    value.rule      = intake.req.src[127:112] ^ {intake.req.sport[7:0], intake.req.proto};
    value.action    = intake.req.dscp[3:0];
    value.error     = intake.vrf_err;
    return value;
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Client map
  initial begin
    client_bank[CLIENT_ROOT] = 0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      client_bank[CLIENT_LPMUPD_NODE+level] = 1 + level;
    end
    client_bank[CLIENT_LPMUPD_RES] = BANK_RES;
    for (int way = 0; way < HOST_WAYS; way++) client_bank[CLIENT_HOST+way] = BANK_HOST + way;
    for (int client = CLIENT_ACL; client < NUM_CLIENTS; client++) client_bank[client] = BANK_ACL;
  end

  always_comb begin
    lpmupd_arb_root_valid = client_valid[CLIENT_ROOT];
    lpmupd_arb_root = client_data[CLIENT_ROOT][$bits(root_acc_t)-1:0];
    client_grant[CLIENT_ROOT] = arb_lpmupd_root_grant;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      lpmupd_arb_node_valid[level] = client_valid[CLIENT_LPMUPD_NODE+level];
      lpmupd_arb_node[level] = client_data[CLIENT_LPMUPD_NODE+level][$bits(node_acc_t)-1:0];
      client_grant[CLIENT_LPMUPD_NODE+level] = arb_lpmupd_node_grant[level];
    end
    lpmupd_arb_res_valid = client_valid[CLIENT_LPMUPD_RES];
    lpmupd_arb_res = client_data[CLIENT_LPMUPD_RES][$bits(res_acc_t)-1:0];
    client_grant[CLIENT_LPMUPD_RES] = arb_lpmupd_res_grant;
    for (int way = 0; way < HOST_WAYS; way++) begin
      lpmupd_arb_host_valid[way] = client_valid[CLIENT_HOST+way];
      lpmupd_arb_host[way] = client_data[CLIENT_HOST+way][$bits(host_acc_t)-1:0];
      client_grant[CLIENT_HOST+way] = arb_lpmupd_host_grant[way];
    end
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      for (int way = 0; way < 2; way++) begin
        aclupd_arb_valid[tuple][way] = client_valid[CLIENT_ACL+2*tuple+way];
        aclupd_arb_acc[tuple][way] = client_data[CLIENT_ACL+2*tuple+way][$bits(acl_acc_t)-1:0];
        client_grant[CLIENT_ACL+2*tuple+way] = arb_aclupd_grant[tuple][way];
      end
    end
  end

  // Bank use and granted accesses, by bank. The access words reach the banks
  // straight from the clients, as in brl_top.
  always_comb begin
    bank_use[0] = pipe_arb_root_use;
    bank_out_valid[0] = arb_pipe_root_valid;
    bank_out_data[0] = WIDE_W'(lpmupd_arb_root);
    for (int level = 0; level < NUM_LEVELS; level++) begin
      bank_use[1+level] = pipe_arb_node_use[level];
      bank_out_valid[1+level] = arb_pipe_node_valid[level];
      bank_out_data[1+level] = WIDE_W'(lpmupd_arb_node[level]);
    end
    bank_use[BANK_RES] = pipe_arb_res_use;
    bank_out_valid[BANK_RES] = arb_pipe_res_valid;
    bank_out_data[BANK_RES] = WIDE_W'(lpmupd_arb_res);
    for (int way = 0; way < HOST_WAYS; way++) begin
      bank_use[BANK_HOST+way] = pipe_arb_host_use[way];
      bank_out_valid[BANK_HOST+way] = arb_pipe_host_valid[way];
      bank_out_data[BANK_HOST+way] = WIDE_W'(lpmupd_arb_host[way]);
    end
    bank_use[BANK_ACL] = probe_arb_acl_use;
    bank_out_valid[BANK_ACL] = |arb_probe_acl_valid;
    bank_out_data[BANK_ACL] = '0;
  end

  // Stand-in pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= PIPE_DEPTH; stage++) stage_q[stage] <= '0;
    end else begin
      stage_q[1].intake <= key_pipe_intake;
      stage_q[1].depth  <= all_banks_busy ? 5'd16 : 5'($urandom_range(16));
      for (int stage = 2; stage <= PIPE_DEPTH; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  function automatic logic stage_active(intake_t intake);
    return intake.walk | (intake.lookup & ~intake.vrf_err);
  endfunction

  always_comb begin
    pipe_arb_root_use = stage_active(key_pipe_intake);
    for (int way = 0; way < HOST_WAYS; way++) begin
      pipe_arb_host_use[way] = stage_active(stage_q[1].intake) &
          (stage_q[1].intake.req.fam == FAM_V6) &
          (stage_q[1].intake.lookup | (stage_q[1].intake.walk_len == 8'd128));
    end
    probe_arb_acl_use = stage_q[1].intake.lookup;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      stage_t stage;
      stage = stage_q[stg_level_acc(level)];
      pipe_arb_node_use[level] = stage.intake.walk
          ? (stage.intake.walk_len != 8'd128) && (4 * level < int'(stage.intake.walk_len))
          : stage.intake.lookup && !stage.intake.vrf_err && (level < int'(stage.depth));
    end
    pipe_arb_res_use = stage_active(stage_q[STG_RES_ACC].intake) &
        stage_q[STG_RES_ACC].intake.lookup;
    pipe_key_result_valid = stage_q[PIPE_DEPTH].intake.lookup;
    pipe_key_result = pipe_answer(stage_q[PIPE_DEPTH].intake);
  end

  // Lookup requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid   <= 1'b0;
      req_request <= test_program::random_request();
    end else if (!req_valid || req_ready) begin
      req_valid   <= !hold_requests && test_program::chance(request_percent);
      req_request <= test_program::random_request();
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ready <= 1'b0;
      aclupd_version <= 1'b0;
    end else begin
      res_ready <= test_program::chance(ready_percent);
      if (test_program::chance(3)) aclupd_version <= ~aclupd_version;
    end
  end

  // Walks, one in flight like the route engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpmupd_key_walk_valid <= 1'b0;
      lpmupd_key_walk <= test_program::random_walk();
      walk_busy <= 0;
    end else begin
      if (walk_busy > 0) walk_busy <= walk_busy - 1;
      if (lpmupd_key_walk_valid && key_lpmupd_walk_ready) begin
        lpmupd_key_walk_valid <= 1'b0;
        walk_busy <= PIPE_DEPTH;
      end else if (!lpmupd_key_walk_valid && walk_busy == 0 && test_program::chance(
              walk_percent
          )) begin
        lpmupd_key_walk_valid <= 1'b1;
        lpmupd_key_walk <= test_program::random_walk();
      end
    end
  end

  // Update clients hold a request until its grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_valid <= '0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        client_data[client] <= test_program::random_access(client);
        client_wait[client] <= 0;
      end
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (!client_valid[client] || client_grant[client]) begin
          client_valid[client] <= (only_client < 0 || only_client == client) && test_program::chance(
              update_percent
          );
          client_data[client] <= test_program::random_access(client);
          client_wait[client] <= 0;
        end else begin
          client_wait[client] <= client_wait[client] + 1;
        end
      end
    end
  end

  // Checks
  always @(posedge clk) begin
    if (!rst_n) begin
      test_program::reset_model();
    end else begin
      test_program::check_cycle();
    end
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    int seed;
    int lookups_before;
    int single_clients [5];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_keyarb: seed %0d", seed);
    errors = 0;
    cycle = 0;
    mode_start = 0;
    mode = MODE_RANDOM;
    hold_requests = 1'b1;
    request_percent = 0;
    ready_percent = 100;
    update_percent = 0;
    walk_percent = 0;
    all_banks_busy = 1'b0;
    init_done = 1'b0;
    max_wait_seen = 0;
    only_client = -1;
    single_clients = '{
        CLIENT_ROOT,
        CLIENT_LPMUPD_NODE + int'($urandom_range(NUM_LEVELS - 1)),
        CLIENT_LPMUPD_RES,
        CLIENT_HOST + int'($urandom_range(HOST_WAYS - 1)),
        CLIENT_ACL + int'($urandom_range(2 * NUM_TUPLES - 1))
    };
    for (int client = 0; client < NUM_CLIENTS; client++) client_grants[client] = 0;

    // Reset and initialization. The reset is driven high first so that its fall is an event.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3 + $urandom_range(20)) @(negedge clk);
    init_done = 1'b1;

    test_program::run_mode(MODE_RANDOM, 3000);

    test_program::set_mode(MODE_FULL_RATE);
    bubbles_seen   = 0;
    window_cycles  = 0;
    window_accepts = 0;
    window_results = 0;
    repeat (2000) @(posedge clk);
    if (window_accepts != window_cycles || window_results != window_cycles)
      test_program::fail($sformatf(
                         "full rate: %0d lookups and %0d results in %0d clocks",
                         window_accepts,
                         window_results,
                         window_cycles
                         ));
    if (bubbles_seen != 0) test_program::fail("bubble without update work");
    $display("full rate: %0d lookups and %0d results in %0d clocks", window_accepts,
             window_results, window_cycles);

    lookups_before = lookups_accepted;
    bubbles_seen   = 0;
    test_program::run_mode(MODE_SATURATE, 4000);
    $display("saturated: %0d lookups, %0d forced bubbles, longest update wait %0d clocks",
             lookups_accepted - lookups_before, bubbles_seen, max_wait_seen);
    if (bubbles_seen == 0) test_program::fail("no forced bubble under saturated updates");
    for (int client = 0; client < NUM_CLIENTS; client++)
    if (client_grants[client] == 0)
      test_program::fail($sformatf("client %0d never granted", client));

    // One waiting client at a time, so that each one alone must force the bubble
    foreach (single_clients[pick]) begin
      only_client  = single_clients[pick];
      bubbles_seen = 0;
      test_program::run_mode(MODE_SATURATE, 300);
      if (bubbles_seen == 0)
        test_program::fail($sformatf("client %0d alone forced no bubble", only_client));
    end
    only_client   = -1;

    credit_stalls = 0;
    test_program::run_mode(MODE_BACKPRESSURE, 1500);
    if (credit_stalls == 0) test_program::fail("backpressure never dropped ready");
    $display("backpressure: ready low for credits in %0d clocks", credit_stalls);

    // Reset in mid-traffic, with requests held across the release
    test_program::run_mode(MODE_RANDOM, 500 + $urandom_range(500));
    request_percent = 100;
    walk_percent = 50;
    test_program::apply_reset(2 + $urandom_range(5));
    repeat ($urandom_range(3)) @(negedge clk);
    init_done = 1'b1;
    repeat (2000) @(posedge clk);

    test_program::run_mode(MODE_RANDOM, 2000);
    test_program::run_mode(MODE_BACKPRESSURE, 1000);

    // Drain
    test_program::set_mode(MODE_RANDOM);
    hold_requests = 1'b1;
    repeat (4 * RESULT_FIFO_DEPTH + PIPE_DEPTH) @(posedge clk);
    if (pending.size() != 0)
      test_program::fail($sformatf("%0d results never returned", pending.size()));

    $display("lookups %0d, results %0d, walks %0d, strobes %0d/%0d, errors %0d", lookups_accepted,
             results_taken, walks_accepted, lookup_strobes, walk_strobes, errors);
    if (errors == 0 && results_taken > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // verilator lint_on UNUSEDSIGNAL

endmodule
