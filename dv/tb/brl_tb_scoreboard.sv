// Port monitors and snapshot scoreboard
// The monitor runs in order inside one clocked block, so it uses blocking assignments and int counters
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module brl_tb_scoreboard
  import brl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         cmd_tvalid,
    input logic         cmd_tready,
    input logic [127:0] cmd_tdata,
    input logic         cmd_tlast,

    input logic        cpl_tvalid,
    input logic        cpl_tready,
    input logic [63:0] cpl_tdata,
    input logic        cpl_tlast,

    input logic axil_awready,
    input logic axil_wready,
    input logic axil_bvalid,
    input logic axil_arready,
    input logic axil_rvalid,

    input logic         req_valid,
    input logic         req_ready,
    input logic [ 11:0] req_vrf,
    input logic         req_fam,
    input logic [127:0] req_dst,
    input logic [127:0] req_src,
    input logic [ 15:0] req_sport,
    input logic [ 15:0] req_dport,
    input logic [  7:0] req_proto,
    input logic [  5:0] req_dscp,
    input logic [ 15:0] req_tag,

    input logic        res_valid,
    input logic        res_ready,
    input logic [15:0] res_tag,
    input logic        res_route_hit,
    input logic [19:0] res_nh,
    input logic [ 7:0] res_len,
    input logic        res_acl_hit,
    input logic [15:0] res_rule,
    input logic [ 3:0] res_action,
    input logic        res_error
);

  typedef struct {
    int     seq;
    cmd_t   cmd;
    longint cycle;
  } flight_t;

  typedef struct {
    acl_key_t  key;
    bit [15:0] tag;
    int        first_seq;
    int        last_seq;
    longint    cycle;
    bit [3:0]  default_action;
    int        default_first;
  } request_t;

  typedef struct packed {
    bit [15:0]     tag;
    route_answer_t route;
    acl_answer_t   acl;
    bit            error;
  } result_t;

  typedef struct {
    request_t request;
    result_t  result;
    bit [3:0] default_at_result;
    int       default_last;
  } check_t;

  // Shared state for the tests
  longint cycle;
  int errors;
  int accepted_seq;
  int completed_seq;
  bit full_allowed;
  int full_count;
  bit full_packing_check;
  int full_packing_checked;
  int peak_result_used;
  bit [3:0] default_action;
  // A test pushes each CONTROL write's action here as the write starts, and holds
  // default_write_open until its response. A lookup may show any action that was held
  // from its request to its result, which can span several writes under backpressure.
  bit [3:0] default_history[$];
  bit default_write_open;
  bit [3:0] status_of_seq[int];
  result_t result_of_tag[bit [15:0]];
  int lookups_accepted;
  int results_seen;
  int results_checked;
  int results_unchecked;
  int check_period;
  int resets_seen;

  // Visibility order. Each command takes effect at one clock, so the table states that
  // results reflect never step back in request order. On unless +NO_ORDER_CHECK is given.
  bit order_check;
  int route_floor_seq;
  int acl_floor_seq;
  int order_violations;

  // Command figures
  longint route_cmd_clocks;
  int route_cmd_count;
  longint route_add_clocks;
  int route_add_count;
  longint route_del_clocks;
  int route_del_count;
  longint accepted_cycle;
  longint completed_cycle;
  longint acl_add_clocks;
  int acl_add_count;

  // Latency figures
  int latency_min;
  int latency_max;
  int latency_samples;

  // Throughput window
  bit window_on;
  int window_min_results;
  int window_max_ready_low;
  longint window_cycles;
  longint window_results;
  int window_worst_results;
  int window_worst_ready_low;
  bit [31:0] window_result_bits;
  bit [31:0] window_ready_low_bits;
  int window_fill;

  flight_t in_flight[$];
  bit [127:0] packet_beats[$];
  request_t waiting[$];
  check_t checks[$];
  longint last_ready_low_cycle;
  longint last_result_cycle;
  longint head_appear_cycle;
  bit stall_res;
  result_t held_result;
  bit stall_cpl;
  bit [63:0] held_cpl;
  bit stall_req;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR [%0d] %s", cycle, message);
    if (errors == 30) $display("ERROR further errors are counted only");
  endfunction

  function automatic void flush();
    in_flight.delete();
    packet_beats.delete();
    waiting.delete();
    checks.delete();
    completed_seq = accepted_seq;
    model_reset(accepted_seq);
    default_action = '0;
    default_history = {4'h0};
    default_write_open = 1'b0;
    stall_res = 1'b0;
    stall_cpl = 1'b0;
    stall_req = 1'b0;
    head_appear_cycle = -1;
    last_result_cycle = -1;
    route_floor_seq = 0;
    acl_floor_seq = 0;
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    accepted_seq = 0;
    completed_seq = 0;
    full_allowed = 1'b0;
    full_count = 0;
    full_packing_check = 1'b0;
    full_packing_checked = 0;
    peak_result_used = 0;
    lookups_accepted = 0;
    results_seen = 0;
    results_checked = 0;
    results_unchecked = 0;
    check_period = 1;
    resets_seen = 0;
    order_check = !$test$plusargs("NO_ORDER_CHECK");
    order_violations = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    latency_samples = 0;
    window_on = 1'b0;
    last_ready_low_cycle = 0;
    route_cmd_clocks = 0;
    route_cmd_count = 0;
    route_add_clocks = 0;
    route_add_count = 0;
    route_del_clocks = 0;
    route_del_count = 0;
    accepted_cycle = 0;
    completed_cycle = 0;
    acl_add_clocks = 0;
    acl_add_count = 0;
    flush();
  end

  function automatic string answer_text(result_t result);
    return $sformatf(
        "route hit %0d nh 0x%05h len %0d, acl hit %0d rule 0x%04h action %0d, error %0d",
        result.route.route_hit,
        result.route.nh,
        result.route.len,
        result.acl.acl_hit,
        result.acl.rule,
        result.acl.action,
        result.error
    );
  endfunction

  function automatic string request_text(request_t request);
    return $sformatf(
        "tag 0x%04h vrf %0d fam %0d dst %032h src %032h sport %0d dport %0d proto %0d dscp %0d",
        request.tag,
        request.key.vrf,
        request.key.fam,
        request.key.dst,
        request.key.src,
        request.key.sport,
        request.key.dport,
        request.key.proto,
        request.key.dscp
    );
  endfunction

  function automatic bit default_held(check_t entry, bit [3:0] action);
    for (int i = entry.request.default_first; i <= entry.default_last; i++)
      if (i >= 0 && i < default_history.size() && default_history[i] == action) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int oldest_first_seq();
    if (checks.size() != 0) return checks[0].request.first_seq;
    if (waiting.size() != 0) return waiting[0].first_seq;
    return completed_seq;
  endfunction

  // Smallest state at or above the floor that each part of the result fits. Taking the
  // smallest keeps the check exact when states give the same answer.
  function automatic void check_order(check_t entry, bit route_ok, bit acl_ok);
    request_t request;
    result_t result;
    int seq;
    int set;
    int last_set;
    acl_answer_t acl;
    request = entry.request;
    result  = entry.result;

    if (route_ok) begin
      seq = (request.first_seq > route_floor_seq) ? request.first_seq : route_floor_seq;
      while (seq <= request.last_seq &&
             route_answer(request.key.vrf, request.key.fam, request.key.dst, seq) != result.route)
        seq++;
      if (seq <= request.last_seq) begin
        route_floor_seq = seq;
      end else begin
        order_violations++;
        fail($sformatf("route order: %s seen %s, older than the table of seq %0d shown before",
                       request_text(request), answer_text(result), route_floor_seq));
      end
    end

    if (acl_ok) begin
      seq = (request.first_seq > acl_floor_seq) ? request.first_seq : acl_floor_seq;
      last_set = -1;
      for (; seq <= request.last_seq; seq++) begin
        set = acl_set_after[seq];
        if (set == last_set) continue;
        last_set = set;
        acl = acl_answer(set, request.key, request.default_action);
        if (acl == result.acl) break;
        if (!acl.acl_hit && !result.acl.acl_hit && result.acl.rule == 0 &&
            (result.acl.action == entry.default_at_result ||
             default_held(entry, result.acl.action)))
          break;
      end
      if (seq <= request.last_seq) begin
        acl_floor_seq = seq;
      end else begin
        order_violations++;
        fail($sformatf("acl order: %s seen %s, older than the version of seq %0d shown before",
                       request_text(request), answer_text(result), acl_floor_seq));
      end
    end
  endfunction

  // Result against every state allowed at its request
  function automatic void check_result(check_t entry);
    request_t request;
    result_t result;
    route_answer_t route;
    acl_answer_t acl;
    bit route_ok;
    bit acl_ok;
    int last_set;

    request = entry.request;
    result  = entry.result;
    results_checked++;

    if (request.key.vrf >= NUM_VRF) begin
      route_ok = (result.route == '0);
      acl_ok = !result.acl.acl_hit && result.acl.rule == 0 &&
          (result.acl.action == request.default_action ||
           default_held(entry, result.acl.action) ||
           result.acl.action == entry.default_at_result);
      if (!route_ok || !acl_ok || !result.error)
        fail($sformatf("out-of-range VRF: %s gave %s", request_text(request), answer_text(result)));
      return;
    end

    if (result.error) fail($sformatf("error flag set: %s", request_text(request)));

    route_ok = 1'b0;
    for (int seq = request.first_seq; seq <= request.last_seq && !route_ok; seq++) begin
      route = route_answer(request.key.vrf, request.key.fam, request.key.dst, seq);
      if (route == result.route) route_ok = 1'b1;
    end

    acl_ok   = 1'b0;
    last_set = -1;
    for (int seq = request.first_seq; seq <= request.last_seq && !acl_ok; seq++) begin
      int set;
      set = acl_set_after[seq];
      if (set == last_set) continue;
      last_set = set;
      acl = acl_answer(set, request.key, request.default_action);
      if (acl == result.acl) acl_ok = 1'b1;
      if (!acl.acl_hit && !result.acl.acl_hit && result.acl.rule == 0 &&
          (result.acl.action == entry.default_at_result ||
           default_held(entry, result.acl.action)))
        acl_ok = 1'b1;
    end

    if (order_check) check_order(entry, route_ok, acl_ok);

    if (!route_ok) begin
      route = route_answer(request.key.vrf, request.key.fam, request.key.dst, request.last_seq);
      fail($sformatf(
           "route mismatch: %s seen %s, expected hit %0d nh 0x%05h len %0d (seq %0d..%0d)",
           request_text(
               request
           ),
           answer_text(
               result
           ),
           route.route_hit,
           route.nh,
           route.len,
           request.first_seq,
           request.last_seq
           ));
    end
    if (!acl_ok) begin
      acl = acl_answer(acl_set_after[request.last_seq], request.key, request.default_action);
      fail($sformatf(
           "acl mismatch: %s seen %s, expected hit %0d rule 0x%04h action %0d (seq %0d..%0d)",
           request_text(
               request
           ),
           answer_text(
               result
           ),
           acl.acl_hit,
           acl.rule,
           acl.action,
           request.first_seq,
           request.last_seq
           ));
    end
  endfunction

  // Completion against the model
  function automatic void check_completion(bit [63:0] data, bit last);
    flight_t entry;
    bit [3:0] status;
    bit [3:0] expected;

    if (in_flight.size() == 0) begin
      fail($sformatf("completion 0x%016h with no command in flight", data));
      return;
    end
    entry = in_flight.pop_front();
    status = data[27:24];
    expected = expected_status(entry.cmd);

    if (!last) fail("cpl_tlast low with cpl_tvalid");
    if (data[63:28] != 0) fail($sformatf("completion upper bits not zero: 0x%016h", data));
    if (data[15:0] != entry.cmd.tag || data[23:16] != entry.cmd.opcode)
      fail($sformatf(
           "completion tag/opcode 0x%04h/0x%02h, expected 0x%04h/0x%02h (seq %0d)",
           data[15:0],
           data[23:16],
           entry.cmd.tag,
           entry.cmd.opcode,
           entry.seq
           ));

    if (status == ST_FULL && expected == ST_OK &&
        (entry.cmd.opcode == OP_ROUTE_ADD || entry.cmd.opcode == OP_ACL_ADD)) begin
      full_count++;
      if (full_packing_check && entry.cmd.opcode == OP_ROUTE_ADD && full_packing_checked < 200) begin
        string reason;
        full_packing_checked++;
        if (!route_full_allowed(entry.cmd, reason))
          fail($sformatf(
               "table full for vrf %0d fam %0d /%0d (tag 0x%04h): %s",
               entry.cmd.vrf,
               entry.cmd.fam,
               entry.cmd.len,
               entry.cmd.tag,
               reason
               ));
      end
      if (!full_allowed)
        fail($sformatf(
             "table full below rated capacity: opcode 0x%02h tag 0x%04h (seq %0d)",
             entry.cmd.opcode,
             entry.cmd.tag,
             entry.seq
             ));
    end else if (status != expected) begin
      fail($sformatf(
           "completion status %0d, expected %0d: opcode 0x%02h tag 0x%04h (seq %0d)",
           status,
           expected,
           entry.cmd.opcode,
           entry.cmd.tag,
           entry.seq
           ));
    end

    if (entry.cmd.opcode == OP_ROUTE_ADD || entry.cmd.opcode == OP_ROUTE_DEL) begin
      route_cmd_clocks += cycle - entry.cycle;
      route_cmd_count++;
    end
    if (entry.cmd.opcode == OP_ROUTE_ADD) begin
      route_add_clocks += cycle - entry.cycle;
      route_add_count++;
    end
    if (entry.cmd.opcode == OP_ROUTE_DEL) begin
      route_del_clocks += cycle - entry.cycle;
      route_del_count++;
    end
    if (entry.cmd.opcode == OP_ACL_ADD) begin
      acl_add_clocks += cycle - entry.cycle;
      acl_add_count++;
    end

    model_apply(entry.cmd, entry.seq, status);
    if (full_count == 0 && bank_used[RESULT_BANK] > peak_result_used)
      peak_result_used = bank_used[RESULT_BANK];
    status_of_seq[entry.seq] = status;
    completed_seq = entry.seq;
    completed_cycle = cycle;
    if (entry.cmd.opcode == OP_ACL_COMMIT) acl_prune(acl_set_after[oldest_first_seq()]);
  endfunction

  // Sliding window of 32 clocks
  function automatic void window_step(bit result_now, bit ready_low_now);
    int results;
    int ready_low;
    window_result_bits = {window_result_bits[30:0], result_now};
    window_ready_low_bits = {window_ready_low_bits[30:0], ready_low_now};
    window_fill++;

    // Requests from the window start reach the result port one latency later
    if (window_fill >= 32) begin
      ready_low = $countones(window_ready_low_bits);
      if (ready_low > window_worst_ready_low) window_worst_ready_low = ready_low;
      if (ready_low > window_max_ready_low)
        fail($sformatf("req_ready low %0d times in the last 32 clocks", ready_low));
    end
    if (window_fill <= LOOKUP_LATENCY) return;
    window_cycles++;
    window_results += result_now;
    if (window_fill >= LOOKUP_LATENCY + 32) begin
      results = $countones(window_result_bits);
      if (results < window_worst_results) window_worst_results = results;
      if (results < window_min_results)
        fail($sformatf("only %0d results in the last 32 clocks", results));
    end
  endfunction

  function automatic void window_start(int min_results, int max_ready_low);
    window_on = 1'b1;
    window_min_results = min_results;
    window_max_ready_low = max_ready_low;
    window_cycles = 0;
    window_results = 0;
    window_worst_results = 32;
    window_worst_ready_low = 0;
    window_fill = 0;
    window_result_bits = '0;
    window_ready_low_bits = '0;
  endfunction

  // Reset is checked from its second rising edge, because a reset that is low
  // when the simulation starts gives the flops behind the reset synchronizer no
  // edge, so they take the reset at the first rising edge
  int reset_edges = 0;

  always @(posedge clk) begin
    cycle++;
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      if (reset_edges > 1 && (cmd_tready || cpl_tvalid || req_ready || res_valid || axil_awready || axil_wready ||
          axil_bvalid || axil_arready || axil_rvalid))
        fail($sformatf(
             "output high during reset: cmd_tready %0d cpl_tvalid %0d req_ready %0d res_valid %0d awready %0d wready %0d bvalid %0d arready %0d rvalid %0d",
             cmd_tready,
             cpl_tvalid,
             req_ready,
             res_valid,
             axil_awready,
             axil_wready,
             axil_bvalid,
             axil_arready,
             axil_rvalid
             ));
      if (in_flight.size() != 0 || waiting.size() != 0 || packet_beats.size() != 0 ||
          checks.size() != 0)
        resets_seen++;
      flush();
    end else begin
      // Command beats
      if (cmd_tvalid && cmd_tready) begin
        packet_beats.push_back(cmd_tdata);
        if (cmd_tlast) begin
          flight_t entry;
          accepted_seq++;
          entry.seq   = accepted_seq;
          entry.cmd   = decode(packet_beats);
          entry.cycle = cycle;
          accepted_cycle = cycle;
          in_flight.push_back(entry);
          packet_beats.delete();
        end
      end

      // Lookup requests
      if (stall_req && !req_valid) fail("req_valid dropped before req_ready");
      stall_req = req_valid && !req_ready;
      if (req_valid && req_ready) begin
        request_t request;
        request.key.vrf = req_vrf;
        request.key.fam = req_fam;
        request.key.dst = req_dst;
        request.key.src = req_src;
        request.key.sport = req_sport;
        request.key.dport = req_dport;
        request.key.proto = req_proto;
        request.key.dscp = req_dscp;
        request.tag = req_tag;
        request.first_seq = completed_seq;
        request.last_seq = accepted_seq;
        request.cycle = cycle;
        request.default_action = default_action;
        request.default_first = default_history.size() - ((default_write_open &&
                                                           default_history.size() > 1) ? 2 : 1);
        waiting.push_back(request);
        lookups_accepted++;
      end

      // Completions
      if (stall_cpl && (!cpl_tvalid || cpl_tdata != held_cpl))
        fail("completion changed before cpl_tready");
      stall_cpl = cpl_tvalid && !cpl_tready;
      held_cpl  = cpl_tdata;
      if (cpl_tvalid && cpl_tready) check_completion(cpl_tdata, cpl_tlast);

      // Results
      begin
        result_t result;
        result.tag = res_tag;
        result.route.route_hit = res_route_hit;
        result.route.nh = res_nh;
        result.route.len = res_len;
        result.acl.acl_hit = res_acl_hit;
        result.acl.rule = res_rule;
        result.acl.action = res_action;
        result.error = res_error;
        if (stall_res && (!res_valid || result != held_result))
          fail("result changed before res_ready");
        stall_res   = res_valid && !res_ready;
        held_result = result;
        if (res_valid && head_appear_cycle < 0) head_appear_cycle = cycle;
        if (!res_ready) last_ready_low_cycle = cycle;

        if (res_valid && res_ready) begin
          results_seen++;
          if (waiting.size() == 0) begin
            fail($sformatf("result tag 0x%04h with no lookup outstanding", res_tag));
          end else begin
            check_t   entry;
            request_t request;
            longint   latency;
            request = waiting.pop_front();
            if (res_tag != request.tag)
              fail($sformatf("result tag 0x%04h, expected 0x%04h", res_tag, request.tag));
            latency = cycle - request.cycle;
            if (head_appear_cycle - request.cycle < LOOKUP_LATENCY)
              fail($sformatf(
                   "result tag 0x%04h valid %0d clocks after its request",
                   res_tag,
                   head_appear_cycle - request.cycle
                   ));
            if (last_ready_low_cycle < request.cycle &&
                last_result_cycle < request.cycle + LOOKUP_LATENCY) begin
              latency_samples++;
              if (latency < latency_min) latency_min = int'(latency);
              if (latency > latency_max) latency_max = int'(latency);
              if (latency != LOOKUP_LATENCY)
                fail($sformatf("result tag 0x%04h latency %0d", res_tag, latency));
            end
            // Long tests compare only every check_period-th result with the model
            entry.request = request;
            entry.result = result;
            entry.default_at_result = default_action;
            entry.default_last = default_history.size() - 1;
            if (check_period <= 1 || results_seen % check_period == 0) checks.push_back(entry);
            else results_unchecked++;
          end
          result_of_tag[res_tag] = result;
          last_result_cycle = cycle;
          head_appear_cycle = -1;
        end
      end

      // Checks once every command in flight at the request has completed
      while (checks.size() != 0 && checks[0].request.last_seq <= completed_seq)
      check_result(checks.pop_front());

      if (window_on) window_step(res_valid && res_ready, !req_ready);
    end
  end

endmodule
