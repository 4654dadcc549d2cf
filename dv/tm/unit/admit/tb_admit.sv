// Unit testbench for brl_tm_admit with a model of the pools
module tb_admit;
  import brl_tm_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_SOURCES = 2 * NUM_PORTS;
  localparam int MAX_LIVE = 8192;
  // The shared pool size of the design may trail the model by two sweeps
  localparam int POOL_LAG = 110;
  // Clocks after a configuration change in which decisions are not compared
  localparam int SETTLE = 150;
  localparam int XOFF_DELAY = 3;
  localparam int HISTORY = 256;
  // Software reads reach the unit at most one clock in four
  localparam int OCC_SPACING = 4;
  // Recompute bounds at the unit, which the block's reset synchronizer and a
  // read's own clock take to the 100 clocks of a SHARED_POOL read
  localparam int PASS_BOUND = 50;
  localparam int FIRST_SUM_BOUND = 96;

  typedef struct {
    int port;
    int egress;
    int class_index;
    int cells;
    pool_e pool;
  } packet_t;

  typedef struct {
    bit    admit;
    pool_e pool;
  } decision_t;

  // Pools as the model keeps them
  typedef struct {
    int queue_min[NUM_QUEUES];
    int queue_shared[NUM_QUEUES];
    int pair_reserve[NUM_PAIRS];
    int pair_shared[NUM_PAIRS];
    int pair_headroom[NUM_PAIRS];
    int shared_used;
    int cells_used;
  } model_t;

  // What xoff of every pair needs, taken in one clock
  typedef struct {
    int level[NUM_PAIRS];
    bit low_room[NUM_PAIRS];
    bit high_room[NUM_PAIRS];
    bit headroom_busy[NUM_PAIRS];
    int used;
    bit lossless[NUM_CLASSES];
  } xoff_snapshot_t;

  logic                                          clk;
  logic                                          rst_n;
  cfg_t                                          cfg;
  logic        [ NUM_PORTS-1:0]                  ing_adm_req_valid;
  admit_req_t  [ NUM_PORTS-1:0]                  ing_adm_req;
  logic        [ NUM_PORTS-1:0]                  adm_ing_req_ready;
  logic        [ NUM_PORTS-1:0]                  adm_ing_resp_valid;
  admit_resp_t [ NUM_PORTS-1:0]                  adm_ing_resp;
  logic        [ NUM_PORTS-1:0]                  ing_adm_rel_valid;
  release_t    [ NUM_PORTS-1:0]                  ing_adm_rel;
  logic        [ NUM_PORTS-1:0]                  adm_ing_rel_ready;
  logic        [ NUM_PORTS-1:0]                  egr_adm_rel_valid;
  release_t    [ NUM_PORTS-1:0]                  egr_adm_rel;
  logic        [ NUM_PORTS-1:0]                  adm_egr_rel_ready;
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff;
  logic                                          csr_adm_occ_read;
  logic        [OCC_ADDR_W-1:0]                  csr_adm_occ_addr;
  logic        [OCC_DATA_W-1:0]                  adm_csr_occ_data;
  logic                                          csr_adm_peak_clear;
  logic                                          csr_adm_check;
  logic        [   CLASS_W-1:0]                  csr_adm_check_class;
  class_cfg_t                                    csr_adm_check_cfg;
  logic                                          adm_csr_check_done;
  logic                                          adm_csr_check_fits;

  brl_tm_admit u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ing_adm_req_valid  (ing_adm_req_valid),
      .ing_adm_req        (ing_adm_req),
      .adm_ing_req_ready  (adm_ing_req_ready),
      .adm_ing_resp_valid (adm_ing_resp_valid),
      .adm_ing_resp       (adm_ing_resp),
      .ing_adm_rel_valid  (ing_adm_rel_valid),
      .ing_adm_rel        (ing_adm_rel),
      .adm_ing_rel_ready  (adm_ing_rel_ready),
      .egr_adm_rel_valid  (egr_adm_rel_valid),
      .egr_adm_rel        (egr_adm_rel),
      .adm_egr_rel_ready  (adm_egr_rel_ready),
      .xoff               (xoff),
      .csr_adm_occ_read   (csr_adm_occ_read),
      .csr_adm_occ_addr   (csr_adm_occ_addr),
      .adm_csr_occ_data   (adm_csr_occ_data),
      .csr_adm_peak_clear (csr_adm_peak_clear),
      .csr_adm_check      (csr_adm_check),
      .csr_adm_check_class(csr_adm_check_class),
      .csr_adm_check_cfg  (csr_adm_check_cfg),
      .adm_csr_check_done (adm_csr_check_done),
      .adm_csr_check_fits (adm_csr_check_fits)
  );

  // Test state
  int unsigned    seed;
  longint         cycle;
  int             errors;
  int             checked_decisions;
  int             loose_decisions;
  int             checked_xoff;
  int             xoff_rises;
  int             admits_by_pool     [         4];
  int             drops;
  int             headroom_drops;
  int             pool_guard_drops;
  int             config_changes;
  bit             largest_only;

  model_t         model;
  int             queue_peak         [NUM_QUEUES];
  int             pair_peak          [ NUM_PAIRS];
  int             shared_peak;
  int             cells_peak;
  // A clear asked for in one step is driven in the next clock, and the peaks
  // then count only the requests accepted from that step on.
  bit             peak_clear_request;
  longint         peak_clear_step;
  // Clear placed around the decision of the next request raised by focus_port
  bit             probe_armed;
  int             probe_offset;
  longint         probe_clear_step;
  int             pool_history       [   HISTORY];
  xoff_snapshot_t snapshot           [   HISTORY];
  longint         settle_until;

  packet_t        live               [  MAX_LIVE];
  int             live_count;

  // Stimulus knobs
  int             request_gap_max;
  int             release_chance;
  bit             releases_paused;
  bit             requests_paused;
  int             focus_queue_chance;
  int             focus_egress;
  int             focus_class        [         2];
  int             focus_port;
  bit             focus_port_only;
  int             fixed_cells;
  bit             request_once;
  // A check under traffic may apply a write that counts for S below zero
  // once the admissions during its pass are in, until those cells drain
  bit             pool_race;

  // Request drivers
  typedef enum int {
    REQ_IDLE,
    REQ_VALID,
    REQ_WAIT
  } request_state_e;

  request_state_e request_state      [  NUM_PORTS];
  int             request_gap        [  NUM_PORTS];
  longint         request_accepted   [  NUM_PORTS];

  // Decisions waiting for their response
  bit             expect_valid       [  NUM_PORTS];
  decision_t      expect_high        [  NUM_PORTS];
  decision_t      expect_low         [  NUM_PORTS];
  bit             expect_loose       [  NUM_PORTS];
  admit_req_t     expect_request     [  NUM_PORTS];

  // Accept of the previous clock, decided in this one
  bit             decide_valid;
  int             decide_port;
  admit_req_t     decide_request;

  // Release drivers and releases applied in the next clock
  bit             release_busy       [NUM_SOURCES];
  release_t       release_pending    [          $];

  // Occupancy reads, checked two clocks after they are issued
  bit             occ_check;
  longint         occ_issued;
  int             occ_check_addr;
  bit             occ_random;
  int             occ_expected_saved;
  longint         occ_last;
  bit             occ_full_rate;
  // A read placed between the issues of entries 30 and 31 of a check's pass
  bit             occ_before_last;
  int             reads_before_last;
  int             occ_queue          [          $];
  bit             xoff_previous      [  NUM_PAIRS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Configuration
  function automatic cfg_t default_config();
    cfg_t result;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      result.class_cfg[class_index].lossless = 1'b0;
      result.class_cfg[class_index].strict = 1'b0;
      result.class_cfg[class_index].egress_alpha = ALPHA_W'(ALPHA_CODE_ONE);
      result.class_cfg[class_index].ingress_alpha = ALPHA_W'(ALPHA_CODE_ONE);
      result.class_cfg[class_index].min_cells = CELL_COUNT_W'(8);
      result.class_cfg[class_index].reserve_cells = '0;
      result.class_cfg[class_index].headroom_cells = '0;
    end
    result.quantum = '0;
    result.xon_offset = CELL_COUNT_W'(16);
    result.mtu = PKT_LEN_W'(MAX_PACKET_BYTES);
    result.ingress_enable = '1;
    result.egress_enable = '1;
    return result;
  endfunction

  function automatic int min_of(input cfg_t config_value, input int class_index);
    return config_value.class_cfg[class_index].lossless ? 0 :
        int'(config_value.class_cfg[class_index].min_cells);
  endfunction

  function automatic int reserve_of(input cfg_t config_value, input int class_index);
    return config_value.class_cfg[class_index].lossless ?
        int'(config_value.class_cfg[class_index].reserve_cells) : 0;
  endfunction

  function automatic int headroom_of(input cfg_t config_value, input int class_index);
    return config_value.class_cfg[class_index].lossless ?
        int'(config_value.class_cfg[class_index].headroom_cells) : 0;
  endfunction

  function automatic int larger(input int first, input int second);
    return first > second ? first : second;
  endfunction

  // S of the model, from held cells and a configuration
  function automatic int pool_of(input cfg_t config_value);
    int reserved;
    reserved = 0;
    for (int index = 0; index < NUM_QUEUES; index++) begin
      reserved += larger(min_of(config_value, index % NUM_CLASSES), model.queue_min[index]);
      reserved += larger(reserve_of(config_value, index % NUM_CLASSES), model.pair_reserve[index]);
      reserved += larger(
          headroom_of(config_value, index % NUM_CLASSES), model.pair_headroom[index]
      );
    end
    return NUM_CELLS - reserved;
  endfunction

  function automatic int slot_of(input longint clock);
    return int'(((clock % HISTORY) + HISTORY) % HISTORY);
  endfunction

  function automatic int threshold_of(input int free, input int code);
    if (free <= 0) return 0;
    if (code >= ALPHA_CODE_ONE) return free << (code - ALPHA_CODE_ONE);
    return free >> (ALPHA_CODE_ONE - code);
  endfunction

  // Expected decision
  function automatic decision_t decide(input int port, input admit_req_t request, input int pool,
                                       input bit count_guard);
    decision_t  result;
    int         queue_index;
    int         pair_index;
    int         class_index;
    int         cells;
    int         free;
    int         threshold;
    bit         fit_buffer;
    bit         fit_shared;
    class_cfg_t class_config;
    queue_index = int'(queue_of(request.egress_port, request.traffic_class));
    class_index = int'(request.traffic_class);
    pair_index = port * NUM_CLASSES + class_index;
    cells = int'(request.cells);
    class_config = cfg.class_cfg[class_index];
    free = pool - model.shared_used;
    fit_buffer = model.cells_used + cells <= NUM_CELLS;
    result.admit = 1'b0;
    result.pool = POOL_SHARED;
    if (!class_config.lossless) begin
      threshold  = threshold_of(free, int'(class_config.egress_alpha));
      fit_shared = model.queue_shared[queue_index] + cells <= threshold && cells <= free;
      if (count_guard && model.queue_shared[queue_index] + cells <= threshold && cells > free &&
          model.queue_min[queue_index] + cells > int'(class_config.min_cells)) begin
        pool_guard_drops++;
      end
      if (fit_buffer && model.queue_min[queue_index] + cells <= int'(class_config.min_cells)) begin
        result = '{1'b1, POOL_MIN};
      end else if (fit_buffer && fit_shared) begin
        result = '{1'b1, POOL_SHARED};
      end
    end else begin
      threshold  = threshold_of(free, int'(class_config.ingress_alpha));
      fit_shared = model.pair_shared[pair_index] + cells <= threshold && cells <= free;
      if (fit_buffer && model.pair_reserve[pair_index] + cells <=
          int'(class_config.reserve_cells)) begin
        result = '{1'b1, POOL_RESERVE};
      end else if (fit_buffer && fit_shared) begin
        result = '{1'b1, POOL_SHARED};
      end else if (fit_buffer && model.pair_headroom[pair_index] + cells <=
                   int'(class_config.headroom_cells)) begin
        result = '{1'b1, POOL_HEADROOM};
      end
    end
    return result;
  endfunction

  // Model updates
  function automatic void model_clear();
    for (int index = 0; index < NUM_QUEUES; index++) begin
      model.queue_min[index] = 0;
      model.queue_shared[index] = 0;
      model.pair_reserve[index] = 0;
      model.pair_shared[index] = 0;
      model.pair_headroom[index] = 0;
    end
    model.shared_used = 0;
    model.cells_used  = 0;
  endfunction

  function automatic void apply_admit(input int port, input admit_req_t request, input pool_e pool);
    int queue_index;
    int pair_index;
    int cells;
    queue_index = int'(queue_of(request.egress_port, request.traffic_class));
    pair_index = port * NUM_CLASSES + int'(request.traffic_class);
    cells = int'(request.cells);
    case (pool)
      POOL_MIN: model.queue_min[queue_index] += cells;
      POOL_SHARED: begin
        model.queue_shared[queue_index] += cells;
        model.pair_shared[pair_index] += cells;
        model.shared_used += cells;
      end
      POOL_RESERVE: model.pair_reserve[pair_index] += cells;
      default: model.pair_headroom[pair_index] += cells;
    endcase
    model.cells_used += cells;
    if (request_accepted[port] < peak_clear_step) return;
    shared_peak = larger(shared_peak, model.shared_used);
    cells_peak  = larger(cells_peak, model.cells_used);
    if (pool == POOL_MIN || pool == POOL_SHARED) begin
      queue_peak[queue_index] = larger(
          queue_peak[queue_index], model.queue_min[queue_index] + model.queue_shared[queue_index]);
    end
    if (pool != POOL_MIN) begin
      pair_peak[pair_index] = larger(
          pair_peak[pair_index],
          model.pair_reserve[pair_index] + model.pair_shared[pair_index] +
              model.pair_headroom[pair_index]
      );
    end
  endfunction

  function automatic void apply_release(input release_t item);
    int queue_index;
    int pair_index;
    int cells;
    queue_index = int'(queue_of(item.egress_port, item.traffic_class));
    pair_index = int'(item.ingress_port) * NUM_CLASSES + int'(item.traffic_class);
    cells = int'(item.cells);
    case (item.pool)
      POOL_MIN: model.queue_min[queue_index] -= cells;
      POOL_SHARED: begin
        model.queue_shared[queue_index] -= cells;
        model.pair_shared[pair_index] -= cells;
        model.shared_used -= cells;
      end
      POOL_RESERVE: model.pair_reserve[pair_index] -= cells;
      default: model.pair_headroom[pair_index] -= cells;
    endcase
    model.cells_used -= cells;
  endfunction

  // xoff of the model
  function automatic xoff_snapshot_t snapshot_of();
    xoff_snapshot_t result;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      int unused;
      unused = int'(cfg.class_cfg[pair%NUM_CLASSES].reserve_cells) - model.pair_reserve[pair];
      if (unused < 0) unused = 0;
      result.level[pair] = model.pair_shared[pair] + MAX_PACKET_CELLS - unused;
      result.low_room[pair] = unused < MAX_PACKET_CELLS;
      result.high_room[pair] = unused >= MAX_PACKET_CELLS + int'(cfg.xon_offset);
      result.headroom_busy[pair] = model.pair_headroom[pair] != 0;
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      result.lossless[class_index] = cfg.class_cfg[class_index].lossless;
    end
    result.used = model.shared_used;
    return result;
  endfunction

  function automatic bit xoff_of(input xoff_snapshot_t state, input int pair, input bit previous,
                                 input int pool, input bit lossless);
    int threshold;
    threshold =
        threshold_of(pool - state.used, int'(cfg.class_cfg[pair%NUM_CLASSES].ingress_alpha));
    if (!lossless) return 1'b0;
    if (state.headroom_busy[pair]) return 1'b1;
    if (!previous) return state.low_room[pair] && threshold < state.level[pair];
    return !state.high_room[pair] && threshold - int'(cfg.xon_offset) < state.level[pair];
  endfunction

  // Live packets
  function automatic void live_add(input packet_t item);
    if (live_count >= MAX_LIVE) begin
      $display("ERROR: live packet table full");
      errors++;
      return;
    end
    live[live_count] = item;
    live_count++;
  endfunction

  function automatic packet_t live_take(input int index);
    packet_t item;
    item = live[index];
    live[index] = live[live_count-1];
    live_count--;
    return item;
  endfunction

  function automatic admit_req_t request_draw(input int port);
    admit_req_t request;
    int         pick;
    request.egress_port   = PORT_W'($urandom_range(0, NUM_PORTS - 1));
    request.traffic_class = CLASS_W'($urandom_range(0, NUM_CLASSES - 1));
    if (int'($urandom_range(0, 99)) < focus_queue_chance) begin
      request.egress_port   = PORT_W'(focus_egress);
      request.traffic_class = CLASS_W'(focus_class[$urandom_range(0, 1)]);
    end
    pick = $urandom_range(0, 9);
    if (fixed_cells > 0) request.cells = PKT_CELLS_W'(fixed_cells);
    else if (largest_only) request.cells = PKT_CELLS_W'(MAX_PACKET_CELLS);
    else if (pick < 4) request.cells = PKT_CELLS_W'($urandom_range(1, 4));
    else if (pick < 7) request.cells = PKT_CELLS_W'(MAX_PACKET_CELLS);
    else request.cells = PKT_CELLS_W'($urandom_range(1, MAX_PACKET_CELLS));
    return request;
  endfunction

  // Drivers and model, once per clock
  always @(posedge clk) begin
    if (rst_n) begin
      cycle_step();
    end
  end

  task automatic cycle_step();
    bit       accepted     [  NUM_PORTS];
    bit       released     [NUM_SOURCES];
    int       pool_now;
    int       pool_low;
    int       occ_expected;
    bit       xoff_high;
    bit       xoff_low;
    bit       hold_now;
    bit       random_read;
    release_t source_item  [NUM_SOURCES];

    for (int port = 0; port < NUM_PORTS; port++) begin
      accepted[port] = ing_adm_req_valid[port] && adm_ing_req_ready[port];
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (source < NUM_PORTS) begin
        released[source] = ing_adm_rel_valid[source] && adm_ing_rel_ready[source];
        source_item[source] = ing_adm_rel[source];
      end else begin
        released[source] = egr_adm_rel_valid[source-NUM_PORTS] &&
            adm_egr_rel_ready[source-NUM_PORTS];
        source_item[source] = egr_adm_rel[source-NUM_PORTS];
      end
    end

    // Responses of the decision of the clock before
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (adm_ing_resp_valid[port]) begin
        decision_t actual;
        actual.admit = adm_ing_resp[port].admit;
        actual.pool  = adm_ing_resp[port].pool;
        if (!expect_valid[port]) begin
          $display("ERROR: cycle %0d port %0d response without a request", cycle, port);
          errors++;
        end else if (cycle - request_accepted[port] != 2) begin
          $display("ERROR: cycle %0d port %0d response after %0d clocks", cycle, port,
                   cycle - request_accepted[port]);
          errors++;
        end else begin
          if (!expect_loose[port]) begin
            if (actual != expect_high[port] && actual != expect_low[port]) begin
              $display(
                  "ERROR: cycle %0d port %0d queue %0d cells %0d: admit %0d pool %0d, model %0d/%0d or %0d/%0d",
                  cycle, port, queue_of(expect_request[port].egress_port,
                                        expect_request[port].traffic_class),
                  expect_request[port].cells, actual.admit, actual.pool, expect_high[port].admit,
                  expect_high[port].pool, expect_low[port].admit, expect_low[port].pool);
              errors++;
            end
            if (expect_high[port] != expect_low[port]) loose_decisions++;
            checked_decisions++;
          end
          if (actual.admit && adm_ing_resp[port].lossless !=
              (actual.pool == POOL_RESERVE || actual.pool == POOL_HEADROOM ||
               (actual.pool == POOL_SHARED && adm_ing_resp[port].lossless))) begin
            $display("ERROR: cycle %0d port %0d pool does not match the mode", cycle, port);
            errors++;
          end
          if (actual.admit) begin
            apply_admit(port, expect_request[port], actual.pool);
            live_add('{port, int'(expect_request[port].egress_port),
                     int'(expect_request[port].traffic_class), int'(expect_request[port].cells),
                     actual.pool});
            admits_by_pool[int'(actual.pool)]++;
          end else begin
            drops++;
            if (adm_ing_resp[port].lossless) headroom_drops++;
          end
        end
        expect_valid[port]  = 1'b0;
        request_state[port] = REQ_IDLE;
        request_gap[port]   = $urandom_range(0, request_gap_max);
      end
    end

    // Occupancy read issued two clocks before, against the counts of the
    // clock before the read
    if (occ_check && cycle == occ_issued + 2) begin
      int region;
      int index;
      region = occ_check_addr / 32;
      index  = occ_check_addr % 32;
      // Peaks trail admissions by a few clocks, so random reads leave them out
      if (!(occ_random && (region == 1 || region == 4 || (region == 5 && index != 1 &&
                                                          index != 2)))) begin
        if (int'(adm_csr_occ_data) != occ_expected_saved) begin
          $display("ERROR: cycle %0d occupancy word 0x%02x reads 0x%08x, model 0x%08x", cycle,
                   occ_check_addr, adm_csr_occ_data, occ_expected_saved);
          errors++;
        end
      end
      occ_check = 1'b0;
    end
    if (occ_check && cycle == occ_issued + 1) begin
      int region;
      int index;
      region = occ_check_addr / 32;
      index  = occ_check_addr % 32;
      case (region)
        0: occ_expected = (model.queue_shared[index] << 16) | model.queue_min[index];
        1: occ_expected = queue_peak[index];
        2: occ_expected = (model.pair_shared[index] << 16) | model.pair_reserve[index];
        3: occ_expected = model.pair_headroom[index];
        4: occ_expected = pair_peak[index];
        default:
        case (index)
          0: occ_expected = pool_of(cfg);
          1: occ_expected = model.shared_used;
          2: occ_expected = model.cells_used;
          3: occ_expected = shared_peak;
          default: occ_expected = cells_peak;
        endcase
      endcase
      occ_expected_saved = occ_expected;
    end

    // Model state of the clock before, for xoff and the pool history
    pool_now = pool_of(cfg);
    if (pool_now < 0 && !pool_race) begin
      $display("ERROR: cycle %0d shared pool below zero (%0d)", cycle, pool_now);
      errors++;
    end
    pool_history[slot_of(cycle-1)] = pool_now;
    snapshot[slot_of(cycle-1)] = snapshot_of();

    // xoff of this clock against the state three clocks back
    if (cycle > settle_until && cycle > 2 * POOL_LAG) begin
      xoff_snapshot_t state;
      int             back;
      back = slot_of(cycle - XOFF_DELAY);
      state = snapshot[back];
      pool_low = pool_history[back];
      for (int shift = 1; shift < POOL_LAG; shift++) begin
        int slot;
        slot = slot_of(cycle - XOFF_DELAY - shift);
        pool_low = pool_history[slot] < pool_low ? pool_history[slot] : pool_low;
      end
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        bit previous;
        previous = xoff_previous[pair];
        xoff_high = xoff_of(state, pair, previous, pool_history[back],
                            cfg.class_cfg[pair%NUM_CLASSES].lossless);
        xoff_low =
            xoff_of(state, pair, previous, pool_low, cfg.class_cfg[pair%NUM_CLASSES].lossless);
        if (xoff_high == xoff_low) begin
          checked_xoff++;
          if (xoff[pair/NUM_CLASSES][pair%NUM_CLASSES] != xoff_high) begin
            $display("ERROR: cycle %0d xoff[%0d][%0d] is %0d, model %0d", cycle, pair / NUM_CLASSES,
                     pair % NUM_CLASSES, xoff[pair/NUM_CLASSES][pair%NUM_CLASSES], xoff_high);
            errors++;
          end
        end
      end
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (xoff[pair/NUM_CLASSES][pair%NUM_CLASSES] && !xoff_previous[pair]) xoff_rises++;
      xoff_previous[pair] = xoff[pair/NUM_CLASSES][pair%NUM_CLASSES];
    end

    // Decision of this clock, for the accept of the clock before
    if (decide_valid) begin
      pool_now = pool_history[slot_of(cycle-1)];
      pool_low = pool_now;
      for (int back = 1; back < POOL_LAG; back++) begin
        int slot;
        slot = slot_of(cycle - 1 - back);
        pool_low = pool_history[slot] < pool_low ? pool_history[slot] : pool_low;
      end
      expect_high[decide_port] = decide(decide_port, decide_request, pool_now, 1'b1);
      expect_low[decide_port] = decide(decide_port, decide_request, pool_low, 1'b0);
      expect_loose[decide_port] = cycle <= settle_until;
      expect_request[decide_port] = decide_request;
      expect_valid[decide_port] = 1'b1;
      decide_valid = 1'b0;
    end

    // Releases handed over in the clock before are applied in this one
    while (release_pending.size() > 0) begin
      apply_release(release_pending.pop_front());
    end

    // Accepts and release handshakes of this clock
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (accepted[port]) begin
        if (decide_valid) begin
          $display("ERROR: cycle %0d two accepts in one clock", cycle);
          errors++;
        end
        decide_valid = 1'b1;
        decide_port = port;
        decide_request = ing_adm_req[port];
        request_accepted[port] = cycle;
        request_state[port] = REQ_WAIT;
        ing_adm_req_valid[port] <= 1'b0;
      end
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (released[source]) begin
        release_pending.push_back(source_item[source]);
        release_busy[source] = 1'b0;
        if (source < NUM_PORTS) ing_adm_rel_valid[source] <= 1'b0;
        else egr_adm_rel_valid[source-NUM_PORTS] <= 1'b0;
      end
    end

    // New requests
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (request_state[port] == REQ_IDLE && (!requests_paused || request_once) &&
          (!focus_port_only || port == focus_port)) begin
        if (request_gap[port] > 0) begin
          request_gap[port]--;
        end else begin
          ing_adm_req[port] <= request_draw(port);
          ing_adm_req_valid[port] <= 1'b1;
          request_state[port] = REQ_VALID;
          request_once = 1'b0;
          if (probe_armed && port == focus_port) begin
            probe_clear_step = cycle + 1 + probe_offset;
            probe_armed = 1'b0;
          end
        end
      end
    end

    // New releases
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!release_busy[source] && !releases_paused && live_count > 0 && int'($urandom_range(
              0, 99
          )) < release_chance) begin
        packet_t  item;
        release_t release_item;
        item = live_take($urandom_range(0, live_count - 1));
        release_item.ingress_port = PORT_W'(item.port);
        release_item.egress_port = PORT_W'(item.egress);
        release_item.traffic_class = CLASS_W'(item.class_index);
        release_item.pool = item.pool;
        release_item.cells = PKT_CELLS_W'(item.cells);
        release_busy[source] = 1'b1;
        if (source < NUM_PORTS) begin
          ing_adm_rel[source] <= release_item;
          ing_adm_rel_valid[source] <= 1'b1;
        end else begin
          egr_adm_rel[source-NUM_PORTS] <= release_item;
          egr_adm_rel_valid[source-NUM_PORTS] <= 1'b1;
        end
      end
    end

    // Peak clear
    csr_adm_peak_clear <= 1'b0;
    if (peak_clear_request || cycle == probe_clear_step) begin
      csr_adm_peak_clear <= 1'b1;
      peak_clear_step = cycle;
      peak_clear_request = 1'b0;
      queue_peak = '{default: 0};
      pair_peak = '{default: 0};
      shared_peak = 0;
      cells_peak = 0;
    end

    // Occupancy reads, from the queue of words or at random
    csr_adm_occ_read <= 1'b0;
    hold_now = occ_before_last && u_dut.check_state_q == u_dut.CHECK_RUN && u_dut.sweep_issue &&
        u_dut.sweep_index_q == QUEUE_W'(NUM_PAIRS - 2);
    if (hold_now) begin
      occ_before_last = 1'b0;
      reads_before_last++;
    end
    random_read = occ_random && $urandom_range(0, 3) == 0;
    if (!occ_check && cycle - occ_last >= OCC_SPACING &&
        (hold_now || occ_queue.size() > 0 || occ_full_rate || random_read)) begin
      int region;
      region = $urandom_range(0, 5);
      if (occ_queue.size() > 0) begin
        occ_check_addr = occ_queue.pop_front();
      end else begin
        occ_check_addr = region == 5 ? 5 * 32 + int'($urandom_range(1, 2)) :
            region * 32 + int'($urandom_range(0, 31));
      end
      csr_adm_occ_read <= 1'b1;
      csr_adm_occ_addr <= OCC_ADDR_W'(occ_check_addr);
      occ_check  = 1'b1;
      occ_issued = cycle;
      occ_last   = cycle;
    end

    cycle++;
  endtask

  // Register block model for class write checks
  // A check asked for with check_request is raised in the next clock and held
  // until done. A check that fits has its configuration applied at the end of
  // the clock of done, as brl_tm_csr applies it. The model's S with the
  // candidate is followed from the raise to the answer, and an answer is
  // exact when that S stayed on one side of zero.
  bit         check_request;
  int         check_class_index;
  class_cfg_t check_candidate;
  bit         check_busy;
  bit         check_answered;
  bit         check_fits;
  int         check_low;
  int         check_high;
  longint     check_raised;
  longint     check_done_clock;
  int         checks_exact;
  int         checks_loose;
  int         checks_refused;

  // Sweep timing seen from the testbench
  // After an apply, the next entry 0 must reach the sweep stage with the new
  // configuration, and on an idle block that pass must sum the model's S.
  bit         apply_watch;
  bit         apply_sum_watch;
  bit         apply_sum_check;
  bit         apply_exact;
  int         applies_summed;
  longint     since_reset;
  longint     last_sum_end;
  bit         sum_seen;
  int         pass_gap_max;
  int         first_sum_clocks;
  int         first_sum_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      csr_adm_check <= 1'b0;
      check_busy = 1'b0;
      apply_watch = 1'b0;
      apply_sum_watch = 1'b0;
      apply_sum_check = 1'b0;
      sum_seen = 1'b0;
      since_reset = 0;
    end else begin
      cfg_t candidate_config;
      int   candidate_pool;

      // Model S with the candidate
      if (check_busy) begin
        candidate_config = cfg;
        candidate_config.class_cfg[check_class_index] = check_candidate;
        candidate_pool = pool_of(candidate_config);
        if (candidate_pool < check_low) check_low = candidate_pool;
        if (candidate_pool > check_high) check_high = candidate_pool;
      end

      // S of the pass after an apply, registered in the clock after its sum
      if (apply_sum_check) begin
        if (int'(u_dut.shared_pool_q) != pool_of(cfg)) begin
          $display("ERROR: cycle %0d the pass after an apply sums S = %0d, model %0d", cycle,
                   u_dut.shared_pool_q, pool_of(cfg));
          errors++;
        end
        applies_summed++;
        apply_sum_check = 1'b0;
      end

      // Pass ends
      if (u_dut.sum_valid_q && u_dut.sum_last_q) begin
        if (!sum_seen) begin
          first_sum_clocks = int'(since_reset);
          if (first_sum_clocks > first_sum_max) first_sum_max = first_sum_clocks;
        end else if (int'(since_reset - last_sum_end) > pass_gap_max) begin
          pass_gap_max = int'(since_reset - last_sum_end);
        end
        sum_seen = 1'b1;
        last_sum_end = since_reset;
        if (apply_sum_watch) begin
          apply_sum_watch = 1'b0;
          apply_sum_check = apply_exact;
        end
      end

      // Entry 0 after an apply
      if (apply_watch && u_dut.sweep_valid_q && u_dut.sweep_pair_q == '0) begin
        if (cfg.class_cfg[check_class_index] != check_candidate) begin
          $display("ERROR: cycle %0d entry 0 reaches the sweep stage with the old configuration",
                   cycle);
          errors++;
        end
        apply_watch = 1'b0;
        apply_sum_watch = 1'b1;
      end

      // Check raise and answer
      if (check_busy && adm_csr_check_done) begin
        csr_adm_check <= 1'b0;
        check_busy = 1'b0;
        check_fits = adm_csr_check_fits;
        check_done_clock = since_reset;
        if (check_low >= 0 || check_high < 0) begin
          checks_exact++;
          if (check_fits != (check_low >= 0)) begin
            $display("ERROR: cycle %0d check of class %0d answers fits %0d, model S %0d", cycle,
                     check_class_index, check_fits, check_low);
            errors++;
          end
        end else begin
          checks_loose++;
        end
        if (!check_fits) checks_refused++;
        if (check_fits && check_low < 0) pool_race = 1'b1;
        if (check_fits) begin
          cfg.class_cfg[check_class_index] <= check_candidate;
          settle_until = cycle + SETTLE;
          if (u_dut.sweep_valid_q && u_dut.sweep_pair_q == '0) begin
            $display("ERROR: cycle %0d entry 0 reaches the sweep stage in the clock of done",
                     cycle);
            errors++;
          end
          apply_watch = 1'b1;
        end
        check_answered = 1'b1;
      end else if (check_request && !check_busy) begin
        csr_adm_check <= 1'b1;
        csr_adm_check_class <= CLASS_W'(check_class_index);
        csr_adm_check_cfg <= check_candidate;
        check_busy = 1'b1;
        check_request = 1'b0;
        check_low = NUM_CELLS;
        check_high = -NUM_CELLS * 200;
        check_raised = since_reset;
      end
      since_reset++;
    end
  end

  // Phases
  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  // A configuration that the register block would refuse is not applied
  task automatic change_config(input cfg_t next, output bit applied);
    applied = 1'b0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (next.class_cfg[class_index].lossless &&
          int'(next.class_cfg[class_index].reserve_cells) <
          MAX_PACKET_CELLS + int'(next.xon_offset)) begin
        return;
      end
    end
    if (pool_of(next) < 0) return;
    @(posedge clk);
    cfg <= next;
    settle_until = cycle + SETTLE;
    applied = 1'b1;
  endtask

  task automatic set_config(input cfg_t next);
    bit applied;
    change_config(next, applied);
    if (!applied) begin
      $display("ERROR: directed configuration refused");
      errors++;
    end
    wait_clocks(SETTLE);
  endtask

  function automatic cfg_t random_config();
    cfg_t next;
    next = cfg;
    next.xon_offset = CELL_COUNT_W'($urandom_range(0, 40));
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      next.class_cfg[class_index].lossless = $urandom_range(0, 3) == 0;
      next.class_cfg[class_index].egress_alpha = ALPHA_W'($urandom_range(0, ALPHA_CODE_MAX));
      next.class_cfg[class_index].ingress_alpha = ALPHA_W'($urandom_range(0, ALPHA_CODE_MAX));
      next.class_cfg[class_index].min_cells = CELL_COUNT_W'($urandom_range(0, 24));
      next.class_cfg[class_index].reserve_cells = CELL_COUNT_W'(
          MAX_PACKET_CELLS + int'(next.xon_offset) + $urandom_range(0, 30));
      next.class_cfg[class_index].headroom_cells = CELL_COUNT_W'($urandom_range(0, 220));
    end
    return next;
  endfunction

  task automatic drain();
    releases_paused = 1'b0;
    requests_paused = 1'b1;
    release_chance  = 60;
    while (live_count > 0 || request_busy()) wait_clocks(1);
    pool_race = 1'b0;
    wait_clocks(2 * POOL_LAG);
  endtask

  function automatic bit request_busy();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (request_state[port] != REQ_IDLE) return 1'b1;
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (release_busy[source]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every count, peak and global, read after a drain
  task automatic check_all_occupancy();
    occ_random = 1'b0;
    for (int word = 0; word < 5 * 32 + 5; word++) begin
      occ_queue.push_back(word);
    end
    while (occ_queue.size() > 0 || occ_check) wait_clocks(1);
    occ_random = 1'b1;
  endtask

  task automatic clear_peaks();
    peak_clear_request = 1'b1;
    while (peak_clear_request) wait_clocks(1);
  endtask

  task automatic wait_requests();
    while (request_busy()) wait_clocks(1);
  endtask

  // One request from focus_port, with a peak clear offset clocks after its
  // decision (before it for a negative offset)
  task automatic probe_clear(input int offset);
    int admitted;
    admitted = admits_by_pool.sum();
    probe_offset = offset;
    probe_armed = 1'b1;
    requests_paused = 1'b0;
    while (probe_armed) wait_clocks(1);
    requests_paused = 1'b1;
    wait_requests();
    wait_clocks(8);
    if (admits_by_pool.sum() == admitted) begin
      $display("ERROR: peak clear probe %0d was not admitted", offset);
      errors++;
    end
    check_all_occupancy();
  endtask

  task automatic traffic(input int clocks);
    requests_paused = 1'b0;
    wait_clocks(clocks);
  endtask

  // One packet of the given cells from one port, with requests paused
  task automatic admit_one(input int port, input int egress, input int class_index,
                           input int cells);
    int admitted;
    admitted = admits_by_pool.sum();
    focus_port_only = 1'b1;
    focus_port = port;
    focus_queue_chance = 100;
    focus_egress = egress;
    focus_class = '{class_index, class_index};
    fixed_cells = cells;
    request_once = 1'b1;
    while (request_once) wait_clocks(1);
    wait_requests();
    wait_clocks(4);
    fixed_cells = 0;
    focus_port_only = 1'b0;
    focus_queue_chance = 0;
    if (admits_by_pool.sum() != admitted + 1) begin
      $display("ERROR: directed packet of %0d cells for class %0d was not admitted", cells,
               class_index);
      errors++;
    end
  endtask

  // One class write check through the register block model
  task automatic class_check(input int class_index, input class_cfg_t candidate, output bit fits);
    check_class_index = class_index;
    check_candidate = candidate;
    check_answered = 1'b0;
    check_request = 1'b1;
    while (!check_answered) wait_clocks(1);
    fits = check_fits;
  endtask

  // A directed check on the idle block, whose model S is exact
  task automatic expect_check(input int class_index, input class_cfg_t candidate,
                              input int expected_pool);
    cfg_t candidate_config;
    bit   fits;
    candidate_config = cfg;
    candidate_config.class_cfg[class_index] = candidate;
    if (pool_of(candidate_config) != expected_pool) begin
      $display("ERROR: directed check of class %0d gives model S %0d, not %0d", class_index,
               pool_of(candidate_config), expected_pool);
      errors++;
    end
    class_check(class_index, candidate, fits);
    if (fits != (expected_pool >= 0)) begin
      $display("ERROR: check of class %0d with S %0d answers fits %0d", class_index, expected_pool,
               fits);
      errors++;
    end
    // The pass after the apply, and its S
    wait_clocks(2 * PASS_BOUND + 8);
  endtask

  // Reset in mid-traffic
  // Every driver, the model and the configuration start afresh, as the
  // register block's reset gives them. The occupancy words are read from the
  // first clock after the reset ends, and SHARED_POOL only once it is summed.
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    requests_paused = 1'b1;
    releases_paused = 1'b1;
    ing_adm_req_valid = '0;
    ing_adm_rel_valid = '0;
    egr_adm_rel_valid = '0;
    csr_adm_occ_read = 1'b0;
    csr_adm_peak_clear = 1'b0;
    peak_clear_request = 1'b0;
    probe_armed = 1'b0;
    probe_clear_step = -1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_state[port] = REQ_IDLE;
      request_gap[port]   = 0;
      expect_valid[port]  = 1'b0;
    end
    release_busy = '{default: 1'b0};
    release_pending.delete();
    decide_valid = 1'b0;
    live_count   = 0;
    model_clear();
    queue_peak = '{default: 0};
    pair_peak = '{default: 0};
    shared_peak = 0;
    cells_peak = 0;
    pool_history = '{default: 0};
    xoff_previous = '{default: 1'b0};
    occ_check = 1'b0;
    occ_queue.delete();
    cfg = default_config();
    check_request = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    settle_until = cycle + SETTLE;

    // QUEUE_OCC[10] read in the first clock after the reset, then every word
    // but SHARED_POOL at one read in four clocks, while a check of
    // CLASS_MIN[0] = 16 is raised from the first clock
    csr_adm_occ_read = 1'b1;
    csr_adm_occ_addr = OCC_ADDR_W'(10);
    occ_check_addr = 10;
    occ_issued = cycle - 1;
    occ_last = cycle - 1;
    occ_check = 1'b1;
    occ_random = 1'b0;
    check_class_index = 0;
    check_candidate = cfg.class_cfg[0];
    check_candidate.min_cells = CELL_COUNT_W'(16);
    check_answered = 1'b0;
    check_request = 1'b1;
    apply_exact = 1'b1;
    for (int word = 0; word < 5 * 32 + 5; word++) begin
      if (word != 5 * 32) occ_queue.push_back(word);
    end
    while (occ_queue.size() > 0 || occ_check) wait_clocks(1);
    occ_random  = 1'b1;
    apply_exact = 1'b0;
    $display("after reset: first S summed at clock %0d, check answered at clock %0d",
             first_sum_clocks, check_done_clock);
    if (!check_answered || !check_fits || cfg.class_cfg[0].min_cells != CELL_COUNT_W'(16)) begin
      $display("ERROR: check raised in the first clock after reset not applied");
      errors++;
    end
    if (first_sum_clocks > FIRST_SUM_BOUND) begin
      $display("ERROR: first S after reset summed at clock %0d", first_sum_clocks);
      errors++;
    end
    wait_clocks(2 * POOL_LAG);
    check_all_occupancy();
  endtask

  // Watchdog
  initial begin
    wait_clocks(MAX_CYCLES);
    $display("ERROR: cycle watchdog of %0d clocks", MAX_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    cfg_t       next;
    class_cfg_t candidate;
    int         boundary;
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    void'($urandom(seed));
    errors = 0;
    pool_guard_drops = 0;
    config_changes = 0;
    largest_only = 1'b0;
    cycle = 0;
    live_count = 0;
    settle_until = 0;
    model_clear();
    queue_peak = '{default: 0};
    pair_peak = '{default: 0};
    shared_peak = 0;
    cells_peak = 0;
    peak_clear_request = 1'b0;
    peak_clear_step = 0;
    probe_armed = 1'b0;
    probe_offset = 0;
    probe_clear_step = -1;
    pool_history = '{default: 0};
    request_gap_max = 6;
    release_chance = 20;
    releases_paused = 1'b0;
    requests_paused = 1'b1;
    focus_queue_chance = 0;
    focus_egress = 0;
    focus_class = '{0, 1};
    focus_port = 0;
    focus_port_only = 1'b0;
    occ_random = 1'b1;
    occ_check = 1'b0;
    decide_valid = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_state[port] = REQ_IDLE;
      request_gap[port]   = 0;
      expect_valid[port]  = 1'b0;
    end
    release_busy = '{default: 1'b0};
    xoff_previous = '{default: 1'b0};
    cfg = default_config();
    ing_adm_req_valid = '0;
    ing_adm_req = '0;
    ing_adm_rel_valid = '0;
    ing_adm_rel = '0;
    egr_adm_rel_valid = '0;
    egr_adm_rel = '0;
    csr_adm_occ_read = 1'b0;
    csr_adm_occ_addr = '0;
    csr_adm_peak_clear = 1'b0;
    csr_adm_check = 1'b0;
    csr_adm_check_class = '0;
    csr_adm_check_cfg = '0;
    check_request = 1'b0;
    check_answered = 1'b0;
    checks_exact = 0;
    checks_loose = 0;
    checks_refused = 0;
    apply_exact = 1'b0;
    applies_summed = 0;
    pass_gap_max = 0;
    first_sum_clocks = 0;
    first_sum_max = 0;
    fixed_cells = 0;
    request_once = 1'b0;
    pool_race = 1'b0;
    occ_last = 0;
    occ_full_rate = 1'b0;
    occ_before_last = 1'b0;
    reads_before_last = 0;
    rst_n = 1'b0;
    wait_clocks(5);
    rst_n = 1'b1;
    settle_until = SETTLE;
    wait_clocks(SETTLE);

    // Reset defaults, every class lossy
    $display("phase: default configuration");
    traffic(6000);
    drain();

    // A lossless class with the headroom of a sender that stops 51 clocks
    // after xoff, beside lossy traffic to the same port. The shared pool is
    // then not a multiple of 72 cells in either build, which the overcommit
    // phase below needs.
    $display("phase: lossless class");
    next = cfg;
    next.xon_offset = CELL_COUNT_W'(16);
    next.class_cfg[3].reserve_cells = CELL_COUNT_W'(MAX_PACKET_CELLS + 16);
    next.class_cfg[3].headroom_cells = CELL_COUNT_W'(140 + 51);
    next.class_cfg[3].ingress_alpha = ALPHA_W'($urandom_range(0, ALPHA_CODE_MAX));
    next.class_cfg[3].lossless = 1'b1;
    set_config(next);
    focus_queue_chance = 60;
    focus_egress = 1;
    focus_class = '{2, 3};
    release_chance = 8;
    traffic(8000);
    drain();

    // Alpha 8 on two lossy queues that never drain
    $display("phase: alpha 8 overcommit");
    next = cfg;
    next.class_cfg[4].egress_alpha = ALPHA_W'(ALPHA_CODE_MAX);
    next.class_cfg[5].egress_alpha = ALPHA_W'(ALPHA_CODE_MAX);
    set_config(next);
    releases_paused = 1'b1;
    largest_only = 1'b1;
    pool_guard_drops = 0;
    // Two queues together first, then one queue at a time, so that an empty
    // queue meets a nearly full pool, where the threshold alone would let a
    // packet take more cells than are free
    focus_queue_chance = 100;
    focus_egress = 2;
    focus_class = '{4, 5};
    traffic(1000);
    for (int stage = 0; stage < 6; stage++) begin
      focus_egress = stage / 2;
      focus_class  = '{4 + stage % 2, 4 + stage % 2};
      traffic(1000);
    end
    largest_only = 1'b0;
    if (model.shared_used < pool_of(cfg) * 3 / 4 || pool_guard_drops == 0) begin
      $display("ERROR: overcommit phase used %0d of %0d shared cells, %0d drops by the pool",
               model.shared_used, pool_of(cfg), pool_guard_drops);
      errors++;
    end
    drain();

    // xoff edges on one pair, with no releases until it is paused
    $display("phase: xoff edges");
    focus_queue_chance = 100;
    focus_egress = 3;
    focus_class = '{3, 3};
    focus_port_only = 1'b1;
    focus_port = 1;
    releases_paused = 1'b1;
    request_gap_max = 2;
    traffic(1500 * NUM_CELLS / 2048);
    if (!xoff[1][3]) begin
      $display("ERROR: xoff[1][3] low with the pair full");
      errors++;
    end
    requests_paused = 1'b1;
    drain();
    if (xoff[1][3]) begin
      $display("ERROR: xoff[1][3] high after the drain");
      errors++;
    end
    focus_port_only = 1'b0;
    request_gap_max = 6;

    // Class write checks on the idle block, at S of exactly 0 and -1
    $display("phase: class write check");
    set_config(default_config());
    releases_paused = 1'b1;
    requests_paused = 1'b1;
    apply_exact = 1'b1;
    boundary = 8 + (NUM_CELLS - NUM_QUEUES * 8) / NUM_PORTS;
    candidate = cfg.class_cfg[0];
    candidate.min_cells = CELL_COUNT_W'(64);
    expect_check(0, candidate, NUM_CELLS - NUM_QUEUES * 8 - NUM_PORTS * 56);
    candidate.min_cells = CELL_COUNT_W'(boundary);
    expect_check(0, candidate, 0);
    candidate.min_cells = CELL_COUNT_W'(boundary + 1);
    expect_check(0, candidate, -NUM_PORTS);
    candidate.min_cells = CELL_COUNT_W'(8);
    expect_check(0, candidate, NUM_CELLS - NUM_QUEUES * 8);
    // The last class, whose pair 31 ends the pass
    candidate = cfg.class_cfg[NUM_CLASSES-1];
    candidate.min_cells = CELL_COUNT_W'(boundary + 1);
    expect_check(NUM_CLASSES - 1, candidate, -NUM_PORTS);
    candidate.min_cells = CELL_COUNT_W'(boundary);
    expect_check(NUM_CLASSES - 1, candidate, 0);
    candidate.min_cells = CELL_COUNT_W'(8);
    expect_check(NUM_CLASSES - 1, candidate, NUM_CELLS - NUM_QUEUES * 8);
    // The same with a read holding the sweep between entries 30 and 31, and
    // no other reads
    occ_random = 1'b0;
    for (int offset = 0; offset <= 1; offset++) begin
      candidate.min_cells = CELL_COUNT_W'(boundary + offset);
      occ_before_last = 1'b1;
      expect_check(NUM_CLASSES - 1, candidate, -NUM_PORTS * offset);
      candidate.min_cells = CELL_COUNT_W'(8);
      occ_before_last = 1'b1;
      expect_check(NUM_CLASSES - 1, candidate, NUM_CELLS - NUM_QUEUES * 8);
    end
    occ_random = 1'b1;
    if (reads_before_last != 4) begin
      $display("ERROR: %0d reads placed before the last entry of a check", reads_before_last);
      errors++;
    end
    // Class 5 made lossless while one of its queues holds 4 cells in MIN, and
    // then 5 cells
    admit_one(0, 0, 5, 4);
    candidate = cfg.class_cfg[5];
    candidate.lossless = 1'b1;
    candidate.reserve_cells = CELL_COUNT_W'(MAX_PACKET_CELLS + 16);
    candidate.headroom_cells = CELL_COUNT_W'(
        (NUM_CELLS - (NUM_QUEUES - NUM_PORTS) * 8 - 4) / NUM_PORTS - MAX_PACKET_CELLS - 16);
    expect_check(5, candidate, 0);
    next = default_config();
    expect_check(5, next.class_cfg[5], NUM_CELLS - NUM_QUEUES * 8);
    admit_one(0, 0, 5, 1);
    expect_check(5, candidate, -1);
    apply_exact = 1'b0;
    if (applies_summed < 5) begin
      $display("ERROR: %0d passes after an apply were summed", applies_summed);
      errors++;
    end
    drain();

    // Class write checks under traffic, with occupancy reads at one in four
    // clocks
    $display("phase: class write check under traffic");
    focus_queue_chance = 30;
    release_chance = 12;
    occ_full_rate = 1'b1;
    requests_paused = 1'b0;
    for (int index = 0; index < 24; index++) begin
      int class_index;
      bit fits;
      traffic(100 + $urandom_range(0, 300));
      class_index = $urandom_range(0, NUM_CLASSES - 1);
      candidate = cfg.class_cfg[class_index];
      candidate.lossless = $urandom_range(0, 2) == 0;
      candidate.min_cells = CELL_COUNT_W
          '($urandom_range(0, 3) == 0 ? $urandom_range(0, NUM_CELLS / 4) : $urandom_range(0, 40));
      candidate.reserve_cells = CELL_COUNT_W'(MAX_PACKET_CELLS + int'(cfg.xon_offset) +
                                              $urandom_range(0, 40));
      candidate.headroom_cells = CELL_COUNT_W
          '($urandom_range(0, 3) == 0 ? $urandom_range(0, NUM_CELLS / 4) : $urandom_range(0, 200));
      class_check(class_index, candidate, fits);
    end
    occ_full_rate = 1'b0;
    traffic(500);
    drain();
    $display("class write checks %0d exact, %0d under a changing S, %0d refused", checks_exact,
             checks_loose, checks_refused);
    $display("longest pass %0d clocks, first S after reset at clock %0d", pass_gap_max,
             first_sum_max);
    if (checks_exact < 20 || checks_refused < 4 || checks_refused == checks_exact + checks_loose)
        begin
      $display("ERROR: class write checks too little exercised");
      errors++;
    end

    // Configuration changes under traffic, shrinking reserves that hold cells
    $display("phase: configuration under traffic");
    focus_queue_chance = 30;
    release_chance = 12;
    requests_paused = 1'b0;
    for (int change = 0; change < 24; change++) begin
      bit applied;
      traffic(400 + $urandom_range(0, 400));
      change_config(random_config(), applied);
      if (applied) config_changes++;
    end
    traffic(1000);
    drain();

    // Reset with cells held in the pools, then traffic on fresh counts
    $display("phase: reset in mid-traffic");
    release_chance = 4;
    traffic(3000);
    reset_mid_traffic();
    release_chance = 12;
    traffic(4000);
    drain();
    check_all_occupancy();

    // Back to the reset configuration, then every count and peak after a drain
    set_config(default_config());
    traffic(2000);
    drain();
    check_all_occupancy();

    // Peak clear
    clear_peaks();
    wait_clocks(4);
    check_all_occupancy();

    // Peak clear with cells held. Every peak reads zero until the next
    // admission, and then the counts right after it. The clear is also placed
    // from one clock before to three clocks after a decision.
    $display("phase: peak clear with cells held");
    releases_paused = 1'b1;
    focus_queue_chance = 0;
    traffic(12);
    requests_paused = 1'b1;
    wait_requests();
    wait_clocks(4);
    if (model.shared_used == 0) begin
      $display("ERROR: no shared cells held at the clear (%0d in all)", model.cells_used);
      errors++;
    end
    clear_peaks();
    wait_clocks(4);
    check_all_occupancy();
    focus_queue_chance = 100;
    focus_egress = 3;
    focus_class = '{6, 7};
    focus_port_only = 1'b1;
    for (int offset = -1; offset <= 3; offset++) begin
      focus_port = (offset + 1) % NUM_PORTS;
      probe_clear(offset);
    end
    focus_port_only = 1'b0;
    focus_queue_chance = 0;
    drain();

    $display("decisions checked %0d (%0d with two answers), xoff checks %0d, xoff rises %0d",
             checked_decisions, loose_decisions, checked_xoff, xoff_rises);
    $display("configuration changes under traffic %0d", config_changes);
    $display("admitted MIN %0d shared %0d reserve %0d headroom %0d, dropped %0d (lossless %0d)",
             admits_by_pool[0], admits_by_pool[1], admits_by_pool[2], admits_by_pool[3], drops,
             headroom_drops);
    if (pass_gap_max > PASS_BOUND || first_sum_max > FIRST_SUM_BOUND) begin
      $display("ERROR: S recomputed every %0d clocks, first at clock %0d after reset",
               pass_gap_max, first_sum_max);
      errors++;
    end
    if (checked_decisions < 1000 || admits_by_pool[3] == 0 || xoff_rises == 0 || drops == 0 ||
        headroom_drops == 0 || config_changes < 8) begin
      $display("ERROR: too little exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
