// Admission of packets into the shared buffer, the occupancy counters and PFC.
// Each counter is kept as cells admitted less cells released, in two RAMs, so
// that a decision and a release can write in the same clock, and a request is
// decided in the clock after its round-robin grant with the writes of the
// clock before forwarded. A background sweep adds up the reserves into the
// shared pool size S, and checks a class write by summing S with its new
// configuration over one pass. A level kept per ingress pair lets xoff be
// evaluated for every pair in every clock with one compare.
module brl_tm_admit
  import brl_tm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // The quanta, MTU and enables are for the other units.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                          cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ NUM_PORTS-1:0]                  ing_adm_req_valid,
    input  admit_req_t  [ NUM_PORTS-1:0]                  ing_adm_req,
    output logic        [ NUM_PORTS-1:0]                  adm_ing_req_ready,
    output logic        [ NUM_PORTS-1:0]                  adm_ing_resp_valid,
    output admit_resp_t [ NUM_PORTS-1:0]                  adm_ing_resp,
    input  logic        [ NUM_PORTS-1:0]                  ing_adm_rel_valid,
    input  release_t    [ NUM_PORTS-1:0]                  ing_adm_rel,
    output logic        [ NUM_PORTS-1:0]                  adm_ing_rel_ready,
    input  logic        [ NUM_PORTS-1:0]                  egr_adm_rel_valid,
    input  release_t    [ NUM_PORTS-1:0]                  egr_adm_rel,
    output logic        [ NUM_PORTS-1:0]                  adm_egr_rel_ready,
    output logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff,
    input  logic                                          csr_adm_occ_read,
    input  logic        [OCC_ADDR_W-1:0]                  csr_adm_occ_addr,
    output logic        [OCC_DATA_W-1:0]                  adm_csr_occ_data,
    input  logic                                          csr_adm_peak_clear,
    input  logic                                          csr_adm_check,
    input  logic        [   CLASS_W-1:0]                  csr_adm_check_class,
    // Only the mode and the three reserves enter S
    // verilator lint_off UNUSEDSIGNAL
    input  class_cfg_t                                    csr_adm_check_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                          adm_csr_check_done,
    output logic                                          adm_csr_check_fits
);

  localparam int NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_SOURCES = 2 * NUM_PORTS;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);
  localparam int COUNT_W = CELL_COUNT_W;
  // Levels and thresholds are signed and hold twice the buffer. A threshold
  // above that is clamped, which changes no compare, because no count or level
  // reaches it.
  localparam int LEVEL_W = CELL_COUNT_W + 2;
  localparam int WIDE_W = LEVEL_W + ALPHA_CODE_MAX - ALPHA_CODE_ONE;
  localparam int SUM_W = CELL_COUNT_W + 8;
  localparam int FIELD_W = OCC_DATA_W / 2;
  // Counter RAMs above this size become macros
  localparam int RAM_FLOP_LIMIT_BITS = 256;

  // Occupancy read map, in words: region [7:5], queue or pair [4:0]
  localparam logic [2:0] OCC_QUEUE = 3'd0;
  localparam logic [2:0] OCC_QUEUE_PEAK = 3'd1;
  localparam logic [2:0] OCC_PAIR = 3'd2;
  localparam logic [2:0] OCC_PAIR_HEADROOM = 3'd3;
  localparam logic [2:0] OCC_PAIR_PEAK = 3'd4;
  localparam logic [2:0] OCC_GLOBAL = 3'd5;
  localparam logic [QUEUE_W-1:0] OCC_SHARED_POOL = 5'd0;
  localparam logic [QUEUE_W-1:0] OCC_SHARED_USED = 5'd1;
  localparam logic [QUEUE_W-1:0] OCC_CELLS_USED = 5'd2;
  localparam logic [QUEUE_W-1:0] OCC_SHARED_PEAK = 5'd3;
  localparam logic [QUEUE_W-1:0] OCC_CELLS_PEAK = 5'd4;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [QUEUE_W-1:0] index_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic signed [SUM_W:0] room_t;

  // Cells of MIN, R and HR, as a class configures them or as one queue and
  // the pair of the same index hold them
  typedef struct packed {
    count_t min;
    count_t reserve;
    count_t headroom;
  } reserve_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WAIT,
    CHECK_RUN,
    CHECK_DONE
  } check_state_e;

  function automatic level_t level_of(input count_t value);
    return level_t'({1'b0, value});
  endfunction

  function automatic logic [ALPHA_W-1:0] alpha_clamped(input logic [ALPHA_W-1:0] code);
    return code > ALPHA_W'(ALPHA_CODE_MAX) ? ALPHA_W'(ALPHA_CODE_MAX) : code;
  endfunction

  // T = alpha * free, rounded down, and zero for a pool that is used up. The
  // code must be clamped already.
  function automatic level_t threshold_of(input level_t free, input logic [ALPHA_W-1:0] code);
    logic [WIDE_W-1:0] wide;
    if (free <= 0) begin
      return '0;
    end else if (code >= ALPHA_W'(ALPHA_CODE_ONE)) begin
      wide = WIDE_W'(free[LEVEL_W-2:0]) << (code - ALPHA_W'(ALPHA_CODE_ONE));
      return wide > WIDE_W'({1'b0, {(LEVEL_W - 1) {1'b1}}}) ? {1'b0, {(LEVEL_W - 1) {1'b1}}} :
          level_t'(wide);
    end else begin
      return free >>> (ALPHA_W'(ALPHA_CODE_ONE) - code);
    end
  endfunction

  function automatic count_t larger(input count_t first, input count_t second);
    return first > second ? first : second;
  endfunction

  // The cells of a class's three reserves that count in S for its mode
  function automatic reserve_t reserve_of(input logic lossless, input reserve_t cells);
    reserve_t result;
    result.min = lossless ? '0 : cells.min;
    result.reserve = lossless ? cells.reserve : '0;
    result.headroom = lossless ? cells.headroom : '0;
    return result;
  endfunction

  function automatic sum_t terms_of(input reserve_t configured, input reserve_t held);
    return sum_t'(larger(configured.min, held.min)) +
        sum_t'(larger(configured.reserve, held.reserve)) +
        sum_t'(larger(configured.headroom, held.headroom));
  endfunction

  function automatic queue_count_t queue_less(input queue_count_t admitted,
                                              input queue_count_t released);
    queue_count_t result;
    result.min = admitted.min - released.min;
    result.shared = admitted.shared - released.shared;
    return result;
  endfunction

  function automatic pair_count_t pair_less(input pair_count_t admitted,
                                            input pair_count_t released);
    pair_count_t result;
    result.reserve  = admitted.reserve - released.reserve;
    result.shared   = admitted.shared - released.shared;
    result.headroom = admitted.headroom - released.headroom;
    return result;
  endfunction

  // A packet's cells added to the counters of its pool
  function automatic queue_count_t queue_plus(input queue_count_t count, input pool_e pool,
                                              input logic [PKT_CELLS_W-1:0] cells);
    queue_count_t result;
    result = count;
    if (pool == POOL_MIN) begin
      result.min = count.min + COUNT_W'(cells);
    end else if (pool == POOL_SHARED) begin
      result.shared = count.shared + COUNT_W'(cells);
    end
    return result;
  endfunction

  function automatic pair_count_t pair_plus(input pair_count_t count, input pool_e pool,
                                            input logic [PKT_CELLS_W-1:0] cells);
    pair_count_t result;
    result = count;
    if (pool == POOL_RESERVE) begin
      result.reserve = count.reserve + COUNT_W'(cells);
    end else if (pool == POOL_SHARED) begin
      result.shared = count.shared + COUNT_W'(cells);
    end else if (pool == POOL_HEADROOM) begin
      result.headroom = count.headroom + COUNT_W'(cells);
    end
    return result;
  endfunction

  // Global counters
  count_t                                shared_used_q;
  count_t                                cells_used_q;
  count_t                                shared_pool_q;
  count_t                                shared_peak_q;
  count_t                                cells_peak_q;

  // Counter RAM init after reset
  logic                                  init_done_q;
  index_t                                init_index_q;
  logic                                  init_write;

  // Request arbitration
  logic         [         NUM_PORTS-1:0] request_grant;
  logic         [            PORT_W-1:0] request_next_q;
  logic         [            PORT_W-1:0] request_port;
  admit_req_t                            request;
  logic                                  request_valid;
  index_t                                request_queue;
  index_t                                request_pair;

  // Decision stage
  logic                                  decide_valid_q;
  logic         [            PORT_W-1:0] decide_port_q;
  index_t                                decide_queue_q;
  index_t                                decide_pair_q;
  logic         [       PKT_CELLS_W-1:0] decide_cells_q;
  logic                                  decide_lossless_q;
  logic         [           ALPHA_W-1:0] decide_alpha_q;
  level_t                                decide_min_room_q;
  level_t                                decide_reserve_room_q;
  level_t                                decide_headroom_room_q;
  level_t                                decide_buffer_room_q;
  queue_count_t                          queue_admitted_read;
  queue_count_t                          queue_released_read;
  pair_count_t                           pair_admitted_read;
  pair_count_t                           pair_released_read;
  queue_count_t                          decide_queue_admitted;
  queue_count_t                          decide_queue_released;
  pair_count_t                           decide_pair_admitted;
  pair_count_t                           decide_pair_released;
  queue_count_t                          decide_queue;
  pair_count_t                           decide_pair;
  level_t                                decide_free;
  level_t                                decide_threshold;
  level_t                                decide_own_shared;
  logic                                  fit_min;
  logic                                  fit_reserve;
  logic                                  fit_shared;
  logic                                  fit_headroom;
  logic                                  fit_buffer;
  logic                                  admit;
  pool_e                                 admit_pool;

  // Response
  logic         [         NUM_PORTS-1:0] resp_valid_q;
  admit_resp_t                           resp_q;

  // Releases
  logic         [       NUM_SOURCES-1:0] release_valid;
  release_t     [       NUM_SOURCES-1:0] release_source;
  logic         [       NUM_SOURCES-1:0] release_grant;
  logic         [          SOURCE_W-1:0] release_next_q;
  logic         [          SOURCE_W-1:0] release_winner;
  release_t                              release_next;
  index_t                                release_next_queue;
  index_t                                release_next_pair;
  logic                                  release_valid_q;
  release_t                              release_q;
  index_t                                release_queue;
  index_t                                release_pair;
  queue_count_t                          release_queue_read;
  pair_count_t                           release_pair_read;
  pair_count_t                           release_pair_admitted_read;
  queue_count_t                          release_queue_released;
  pair_count_t                           release_pair_released;
  pair_count_t                           release_pair_admitted;

  // Counter writes of this clock
  logic                                  queue_admit_write;
  logic                                  pair_admit_write;
  queue_count_t                          queue_admit_value;
  pair_count_t                           pair_admit_value;
  logic                                  queue_release_write;
  logic                                  pair_release_write;
  queue_count_t                          queue_release_value;
  pair_count_t                           pair_release_value;
  logic                                  queue_admit_last_q;
  index_t                                queue_admit_last_index_q;
  queue_count_t                          queue_admit_last_value_q;
  logic                                  pair_admit_last_q;
  index_t                                pair_admit_last_index_q;
  pair_count_t                           pair_admit_last_value_q;
  logic                                  queue_release_last_q;
  index_t                                queue_release_last_index_q;
  queue_count_t                          queue_release_last_value_q;
  logic                                  pair_release_last_q;
  index_t                                pair_release_last_index_q;
  pair_count_t                           pair_release_last_value_q;
  logic                                  same_queue;
  logic                                  same_pair;
  count_t                                shared_used_next;
  count_t                                cells_used_next;
  queue_count_t                          queue_admit_after;
  pair_count_t                           pair_admit_after;
  pair_count_t                           pair_release_after;

  // Class thresholds for xoff
  level_t                                class_threshold_q          [NUM_CLASSES];
  level_t                                class_threshold_xon_q      [NUM_CLASSES];

  // Sweep of the reserves, and occupancy reads
  index_t                                sweep_index_q;
  logic                                  sweep_issue;
  index_t                                scan_index;
  logic                                  scan_sweep_q;
  logic                                  scan_last_q;
  index_t                                scan_pair_q;
  logic         [OCC_ADDR_W-QUEUE_W-1:0] occ_region_q;
  logic                                  occ_ready_q;
  queue_count_t                          scan_queue_admitted;
  queue_count_t                          scan_queue_released;
  pair_count_t                           scan_pair_admitted;
  pair_count_t                           scan_pair_released;
  queue_count_t                          scan_queue;
  pair_count_t                           scan_pair;
  logic                                  sweep_valid_q;
  logic                                  sweep_last_q;
  index_t                                sweep_pair_q;
  count_t                                sweep_queue_min_q;
  pair_count_t                           sweep_pair_count_q;
  logic                                  sum_valid_q;
  logic                                  sum_last_q;
  sum_t                                  sum_terms_q;
  sum_t                                  sum_q;
  sum_t                                  sum_total;
  sum_t                                  sweep_terms;
  logic         [           CLASS_W-1:0] sweep_class;
  reserve_t                              sweep_reserve;
  reserve_t                              sweep_held;

  // Configuration check
  check_state_e                          check_state_q;
  // The alphas and the strict bit play no part in S
  // verilator lint_off UNUSEDSIGNAL
  class_cfg_t                            scan_check_config;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  sweep_check_lossless_q;
  reserve_t                              sweep_check_cells_q;
  sum_t                                  check_terms;
  sum_t                                  sum_check_terms_q;
  logic                                  sum_check_match_q;
  sum_t                                  sum_check_term;
  logic                                  check_first;
  logic                                  check_last;
  room_t                                 check_room_q;
  room_t                                 check_left;
  logic                                  check_done_q;
  logic                                  check_fits_q;

  // High-water marks read by the CSR
  count_t                                queue_peak_occ;
  count_t                                pair_peak_occ;
  logic                                  queue_peak_occ_set_q;
  logic                                  pair_peak_occ_set_q;
  logic         [        OCC_DATA_W-1:0] global_occ;
  logic         [        OCC_DATA_W-1:0] global_occ_q;

  // Counter RAM init
  // The admitted and released counts start equal, so every RAM is written
  // with zeros before the first request or release is taken.
  assign init_write = !init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == index_t'(NUM_QUEUES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // Request arbitration
  always_comb begin
    request_grant = '0;
    if (init_done_q) begin
      for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
        if (ing_adm_req_valid[(int'(request_next_q)+offset)%NUM_PORTS]) begin
          request_grant = NUM_PORTS'(1) << ((int'(request_next_q) + offset) % NUM_PORTS);
        end
      end
    end
  end

  always_comb begin
    request_port = '0;
    request = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (request_grant[port]) begin
        request_port = PORT_W'(port);
        request = ing_adm_req[port];
      end
    end
  end

  assign request_valid = |request_grant;
  assign adm_ing_req_ready = request_grant;
  assign request_queue = queue_of(request.egress_port, request.traffic_class);
  assign request_pair = {request_port, request.traffic_class};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_next_q <= '0;
    end else if (request_valid) begin
      request_next_q <= request_port + 1'b1;
    end
  end

  // Decision stage inputs
  // Every class field that the decision uses is taken here, one clock ahead
  // of the compares, to keep the configuration ports and the class mux off
  // the path to the counters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= request_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) begin
      decide_port_q <= request_port;
      decide_queue_q <= request_queue;
      decide_pair_q <= request_pair;
      decide_cells_q <= request.cells;
      decide_lossless_q <= cfg.class_cfg[request.traffic_class].lossless;
      decide_alpha_q <= alpha_clamped(
          cfg.class_cfg[request.traffic_class].lossless ?
              cfg.class_cfg[request.traffic_class].ingress_alpha :
              cfg.class_cfg[request.traffic_class].egress_alpha
      );
      decide_min_room_q <= level_of(
          cfg.class_cfg[request.traffic_class].min_cells
      ) - level_t'(request.cells);
      decide_reserve_room_q <= level_of(
          cfg.class_cfg[request.traffic_class].reserve_cells
      ) - level_t'(request.cells);
      decide_headroom_room_q <= level_of(
          cfg.class_cfg[request.traffic_class].headroom_cells
      ) - level_t'(request.cells);
      decide_buffer_room_q <= level_t'(NUM_CELLS) - level_t'(request.cells);
    end
  end

  // Counter RAMs
  // Each count is the admitted RAM less the released RAM of its queue or pair.
  // The admitted RAMs are written by decisions and the released RAMs by
  // releases, and every RAM has a copy per reader.
  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          ($bits(queue_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_admitted_decide (
      .clk       (clk),
      .read_en   (request_valid),
      .read_addr (request_queue),
      .read_data (queue_admitted_read),
      .write_en  (queue_admit_write || init_write),
      .write_addr(init_write ? init_index_q : decide_queue_q),
      .write_data(init_write ? '0 : queue_admit_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          ($bits(queue_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_released_decide (
      .clk       (clk),
      .read_en   (request_valid),
      .read_addr (request_queue),
      .read_data (queue_released_read),
      .write_en  (queue_release_write || init_write),
      .write_addr(init_write ? init_index_q : release_queue),
      .write_data(init_write ? '0 : queue_release_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          ($bits(pair_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_admitted_decide (
      .clk       (clk),
      .read_en   (request_valid),
      .read_addr (request_pair),
      .read_data (pair_admitted_read),
      .write_en  (pair_admit_write || init_write),
      .write_addr(init_write ? init_index_q : decide_pair_q),
      .write_data(init_write ? '0 : pair_admit_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          ($bits(pair_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_released_decide (
      .clk       (clk),
      .read_en   (request_valid),
      .read_addr (request_pair),
      .read_data (pair_released_read),
      .write_en  (pair_release_write || init_write),
      .write_addr(init_write ? init_index_q : release_pair),
      .write_data(init_write ? '0 : pair_release_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          ($bits(queue_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_released_release (
      .clk       (clk),
      .read_en   (|release_grant),
      .read_addr (release_next_queue),
      .read_data (release_queue_read),
      .write_en  (queue_release_write || init_write),
      .write_addr(init_write ? init_index_q : release_queue),
      .write_data(init_write ? '0 : queue_release_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          ($bits(pair_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_released_release (
      .clk       (clk),
      .read_en   (|release_grant),
      .read_addr (release_next_pair),
      .read_data (release_pair_read),
      .write_en  (pair_release_write || init_write),
      .write_addr(init_write ? init_index_q : release_pair),
      .write_data(init_write ? '0 : pair_release_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          ($bits(pair_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_admitted_release (
      .clk       (clk),
      .read_en   (|release_grant),
      .read_addr (release_next_pair),
      .read_data (release_pair_admitted_read),
      .write_en  (pair_admit_write || init_write),
      .write_addr(init_write ? init_index_q : decide_pair_q),
      .write_data(init_write ? '0 : pair_admit_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          ($bits(queue_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_admitted_scan (
      .clk       (clk),
      .read_en   (1'b1),
      .read_addr (scan_index),
      .read_data (scan_queue_admitted),
      .write_en  (queue_admit_write || init_write),
      .write_addr(init_write ? init_index_q : decide_queue_q),
      .write_data(init_write ? '0 : queue_admit_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          ($bits(queue_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_released_scan (
      .clk       (clk),
      .read_en   (1'b1),
      .read_addr (scan_index),
      .read_data (scan_queue_released),
      .write_en  (queue_release_write || init_write),
      .write_addr(init_write ? init_index_q : release_queue),
      .write_data(init_write ? '0 : queue_release_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          ($bits(pair_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_admitted_scan (
      .clk       (clk),
      .read_en   (1'b1),
      .read_addr (scan_index),
      .read_data (scan_pair_admitted),
      .write_en  (pair_admit_write || init_write),
      .write_addr(init_write ? init_index_q : decide_pair_q),
      .write_data(init_write ? '0 : pair_admit_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          ($bits(pair_count_t)),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_released_scan (
      .clk       (clk),
      .read_en   (1'b1),
      .read_addr (scan_index),
      .read_data (scan_pair_released),
      .write_en  (pair_release_write || init_write),
      .write_addr(init_write ? init_index_q : release_pair),
      .write_data(init_write ? '0 : pair_release_value)
  );

  // Counts seen by the decision
  // The RAMs missed the writes of the clock before, which are forwarded.
  always_comb begin
    decide_queue_admitted = queue_admitted_read;
    if (queue_admit_last_q && queue_admit_last_index_q == decide_queue_q) begin
      decide_queue_admitted = queue_admit_last_value_q;
    end
    decide_queue_released = queue_released_read;
    if (queue_release_last_q && queue_release_last_index_q == decide_queue_q) begin
      decide_queue_released = queue_release_last_value_q;
    end
    decide_pair_admitted = pair_admitted_read;
    if (pair_admit_last_q && pair_admit_last_index_q == decide_pair_q) begin
      decide_pair_admitted = pair_admit_last_value_q;
    end
    decide_pair_released = pair_released_read;
    if (pair_release_last_q && pair_release_last_index_q == decide_pair_q) begin
      decide_pair_released = pair_release_last_value_q;
    end
  end

  assign decide_queue = queue_less(decide_queue_admitted, decide_queue_released);
  assign decide_pair = pair_less(decide_pair_admitted, decide_pair_released);
  assign decide_free = level_of(shared_pool_q) - level_of(shared_used_q);
  assign decide_threshold = threshold_of(decide_free, decide_alpha_q);
  assign decide_own_shared = level_of(
      decide_lossless_q ? decide_pair.shared : decide_queue.shared
  ) + level_t'(decide_cells_q);

  // Pool choice
  assign fit_min = level_of(decide_queue.min) <= decide_min_room_q;
  assign fit_reserve = level_of(decide_pair.reserve) <= decide_reserve_room_q;
  assign fit_headroom = level_of(decide_pair.headroom) <= decide_headroom_room_q;
  assign fit_shared = decide_own_shared <= decide_threshold &&
      level_t'(decide_cells_q) <= decide_free;
  assign fit_buffer = level_of(cells_used_q) <= decide_buffer_room_q;

  always_comb begin
    admit = 1'b0;
    admit_pool = POOL_SHARED;
    if (decide_valid_q && fit_buffer) begin
      if (!decide_lossless_q) begin
        if (fit_min) begin
          admit = 1'b1;
          admit_pool = POOL_MIN;
        end else if (fit_shared) begin
          admit = 1'b1;
          admit_pool = POOL_SHARED;
        end
      end else begin
        if (fit_reserve) begin
          admit = 1'b1;
          admit_pool = POOL_RESERVE;
        end else if (fit_shared) begin
          admit = 1'b1;
          admit_pool = POOL_SHARED;
        end else if (fit_headroom) begin
          admit = 1'b1;
          admit_pool = POOL_HEADROOM;
        end
      end
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= '0;
    end else begin
      resp_valid_q <= decide_valid_q ? NUM_PORTS'(1) << decide_port_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      resp_q.admit <= admit;
      resp_q.lossless <= decide_lossless_q;
      resp_q.pool <= admit_pool;
    end
  end

  assign adm_ing_resp_valid = resp_valid_q;
  assign adm_ing_resp = {NUM_PORTS{resp_q}};

  // Release arbitration
  // Sources hold their release until granted, one per clock round-robin, so
  // the grant register is the queue that feeds the counters.
  assign release_valid = {egr_adm_rel_valid, ing_adm_rel_valid};
  assign release_source = {egr_adm_rel, ing_adm_rel};

  always_comb begin
    release_grant = '0;
    if (init_done_q) begin
      for (int offset = NUM_SOURCES - 1; offset >= 0; offset--) begin
        if (release_valid[(int'(release_next_q)+offset)%NUM_SOURCES]) begin
          release_grant = NUM_SOURCES'(1) << ((int'(release_next_q) + offset) % NUM_SOURCES);
        end
      end
    end
  end

  always_comb begin
    release_next   = '0;
    release_winner = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (release_grant[source]) begin
        release_next   = release_source[source];
        release_winner = SOURCE_W'(source);
      end
    end
  end

  assign adm_ing_rel_ready  = release_grant[NUM_PORTS-1:0];
  assign adm_egr_rel_ready  = release_grant[NUM_SOURCES-1:NUM_PORTS];
  assign release_next_queue = queue_of(release_next.egress_port, release_next.traffic_class);
  assign release_next_pair  = {release_next.ingress_port, release_next.traffic_class};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_next_q  <= '0;
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= |release_grant;
      if (|release_grant) begin
        release_next_q <= release_winner + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|release_grant) begin
      release_q <= release_next;
    end
  end

  assign release_queue = queue_of(release_q.egress_port, release_q.traffic_class);
  assign release_pair  = {release_q.ingress_port, release_q.traffic_class};

  always_comb begin
    release_queue_released = release_queue_read;
    if (queue_release_last_q && queue_release_last_index_q == release_queue) begin
      release_queue_released = queue_release_last_value_q;
    end
    release_pair_released = release_pair_read;
    if (pair_release_last_q && pair_release_last_index_q == release_pair) begin
      release_pair_released = pair_release_last_value_q;
    end
    release_pair_admitted = release_pair_admitted_read;
    if (pair_admit_last_q && pair_admit_last_index_q == release_pair) begin
      release_pair_admitted = pair_admit_last_value_q;
    end
  end

  // Counter writes
  assign queue_admit_write = admit && (admit_pool == POOL_MIN || admit_pool == POOL_SHARED);
  assign pair_admit_write = admit && admit_pool != POOL_MIN;
  assign queue_admit_value = queue_plus(decide_queue_admitted, admit_pool, decide_cells_q);
  assign pair_admit_value = pair_plus(decide_pair_admitted, admit_pool, decide_cells_q);
  assign queue_release_write = release_valid_q &&
      (release_q.pool == POOL_MIN || release_q.pool == POOL_SHARED);
  assign pair_release_write = release_valid_q && release_q.pool != POOL_MIN;
  assign queue_release_value = queue_plus(release_queue_released, release_q.pool, release_q.cells);
  assign pair_release_value = pair_plus(release_pair_released, release_q.pool, release_q.cells);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_admit_last_q   <= 1'b0;
      pair_admit_last_q    <= 1'b0;
      queue_release_last_q <= 1'b0;
      pair_release_last_q  <= 1'b0;
    end else begin
      queue_admit_last_q   <= queue_admit_write;
      pair_admit_last_q    <= pair_admit_write;
      queue_release_last_q <= queue_release_write;
      pair_release_last_q  <= pair_release_write;
    end
  end

  always_ff @(posedge clk) begin
    queue_admit_last_index_q <= decide_queue_q;
    queue_admit_last_value_q <= queue_admit_value;
    pair_admit_last_index_q <= decide_pair_q;
    pair_admit_last_value_q <= pair_admit_value;
    queue_release_last_index_q <= release_queue;
    queue_release_last_value_q <= queue_release_value;
    pair_release_last_index_q <= release_pair;
    pair_release_last_value_q <= pair_release_value;
  end

  // Shared and total cells in use
  assign shared_used_next = shared_used_q +
      (admit && admit_pool == POOL_SHARED ? COUNT_W'(decide_cells_q) : '0) -
      (release_valid_q && release_q.pool == POOL_SHARED ? COUNT_W'(release_q.cells) : '0);
  assign cells_used_next = cells_used_q + (admit ? COUNT_W'(decide_cells_q) : '0) -
      (release_valid_q ? COUNT_W'(release_q.cells) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_used_q <= '0;
      cells_used_q  <= '0;
    end else begin
      shared_used_q <= shared_used_next;
      cells_used_q  <= cells_used_next;
    end
  end

  // Counts after this clock's writes
  // The pair state and the high-water marks are refreshed from them in the
  // next clock.
  assign same_queue = queue_release_write && release_queue == decide_queue_q;
  assign same_pair = pair_release_write && release_pair == decide_pair_q;
  assign queue_admit_after = queue_less(
      queue_admit_write ? queue_admit_value : decide_queue_admitted,
      same_queue ? queue_release_value : decide_queue_released
  );
  assign pair_admit_after = pair_less(
      pair_admit_write ? pair_admit_value : decide_pair_admitted,
      same_pair ? pair_release_value : decide_pair_released
  );
  assign pair_release_after = pair_less(
      pair_admit_write && release_pair == decide_pair_q ? pair_admit_value : release_pair_admitted,
      pair_release_value
  );

  // Pair state and xoff
  brl_tm_admit_xoff u_xoff (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .pair_admit_write     (pair_admit_write),
      .pair_release_write   (pair_release_write),
      .same_pair            (same_pair),
      .decide_pair_q        (decide_pair_q),
      .release_pair         (release_pair),
      .pair_admit_after     (pair_admit_after),
      .pair_release_after   (pair_release_after),
      .sweep_valid_q        (sweep_valid_q),
      .sweep_pair_q         (sweep_pair_q),
      .sweep_pair_count_q   (sweep_pair_count_q),
      .class_threshold_q    (class_threshold_q),
      .class_threshold_xon_q(class_threshold_xon_q),
      .xoff                 (xoff)
  );

  // Class thresholds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_threshold_q[class_index] <= '0;
        class_threshold_xon_q[class_index] <= '0;
      end
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_threshold_q[class_index] <= threshold_of(
            decide_free, alpha_clamped(cfg.class_cfg[class_index].ingress_alpha)
        );
        class_threshold_xon_q[class_index] <= threshold_of(
            decide_free, alpha_clamped(cfg.class_cfg[class_index].ingress_alpha)
        ) - level_of(
            cfg.xon_offset
        );
      end
    end
  end

  // Counter scan
  // The sweep reads one queue and one pair per clock. An occupancy read takes
  // the scan RAMs for one clock, and the sweep waits. A check also holds the
  // sweep for one clock after its pass, in the scan stage of entry 31, so
  // that the next entry 0 reaches the sweep stage in the clock after done,
  // with the configuration that the CSR applies on done. The CSR issues a
  // read at most one clock in four, so a pass takes at most 32 + 11 + 1 = 44
  // clocks, and the first S after reset is registered within 78 clocks (32
  // clocks of RAM clear, a pass of 43 and 3 of pipeline).
  assign sweep_issue = init_done_q && !csr_adm_occ_read &&
      !(check_state_q == CHECK_RUN && scan_sweep_q && scan_last_q);
  assign scan_index = csr_adm_occ_read ? csr_adm_occ_addr[QUEUE_W-1:0] : sweep_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q <= '0;
      scan_sweep_q  <= 1'b0;
    end else begin
      scan_sweep_q <= sweep_issue;
      if (sweep_issue) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    scan_last_q <= sweep_index_q == index_t'(NUM_PAIRS - 1);
    scan_pair_q <= sweep_index_q;
    if (csr_adm_occ_read) begin
      occ_region_q <= csr_adm_occ_addr[OCC_ADDR_W-1:QUEUE_W];
      occ_ready_q  <= init_done_q;
    end
  end

  assign scan_queue = queue_less(scan_queue_admitted, scan_queue_released);
  assign scan_pair  = pair_less(scan_pair_admitted, scan_pair_released);

  // Shared pool sweep
  // Every term max(configured, held) only falls while the configuration
  // holds, and a class write applies between two passes, so the sum of a pass
  // is never below the reserves at its end. A pass counts only if it started
  // after the counter RAMs were cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      sum_q <= '0;
      shared_pool_q <= '0;
    end else begin
      sweep_valid_q <= scan_sweep_q;
      sum_valid_q   <= sweep_valid_q;
      if (sum_valid_q) begin
        if (sum_last_q) begin
          sum_q <= '0;
          shared_pool_q <= sum_total > SUM_W'(NUM_CELLS) ? '0 :
              count_t'(SUM_W'(NUM_CELLS) - sum_total);
        end else begin
          sum_q <= sum_total;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    sweep_last_q <= scan_last_q;
    sweep_pair_q <= scan_pair_q;
    sweep_queue_min_q <= scan_queue.min;
    sweep_pair_count_q <= scan_pair;
    sum_last_q <= sweep_last_q;
    sum_terms_q <= sweep_terms;
  end

  assign sweep_class = sweep_pair_q[CLASS_W-1:0];
  assign sweep_reserve = reserve_of(
      cfg.class_cfg[sweep_class].lossless,
      '{
          min: cfg.class_cfg[sweep_class].min_cells,
          reserve: cfg.class_cfg[sweep_class].reserve_cells,
          headroom: cfg.class_cfg[sweep_class].headroom_cells
      }
  );
  assign sweep_held = '{
          min: sweep_queue_min_q,
          reserve: sweep_pair_count_q.reserve,
          headroom: sweep_pair_count_q.headroom
      };
  assign sweep_terms = terms_of(sweep_reserve, sweep_held);
  assign sum_total = sum_q + sum_terms_q;

  // Configuration check
  // The CSR holds csr_adm_check, the class and its new configuration until
  // done. Over the first pass that reaches the sweep stage at entry 0 after
  // the check was raised, we add up the terms with that configuration in
  // place of the class's own, as the room left in the buffer. Entries 0 to 30
  // are taken in the sum stage, from the regular terms or from candidate
  // terms registered beside them. Entry 31 is decided in its sweep stage, so
  // that done comes in the clock after it, and its configured terms are
  // those of the last class. The configured terms are registered in the scan
  // stage, which keeps the configuration ports off the adders.
  assign scan_check_config = scan_last_q && csr_adm_check_class != CLASS_W'(NUM_CLASSES - 1) ?
      cfg.class_cfg[NUM_CLASSES-1] : csr_adm_check_cfg;

  always_ff @(posedge clk) begin
    sweep_check_lossless_q <= scan_check_config.lossless;
    sweep_check_cells_q <= '{
        min: scan_check_config.min_cells,
        reserve: scan_check_config.reserve_cells,
        headroom: scan_check_config.headroom_cells
    };
  end

  assign check_terms = terms_of(
      reserve_of(sweep_check_lossless_q, sweep_check_cells_q), sweep_held
  );

  always_ff @(posedge clk) begin
    sum_check_terms_q <= check_terms;
    sum_check_match_q <= sweep_class == csr_adm_check_class;
  end

  assign sum_check_term = sum_check_match_q ? sum_check_terms_q : sum_terms_q;
  assign check_first = check_state_q == CHECK_WAIT && sweep_valid_q && sweep_pair_q == '0;
  assign check_last = check_state_q == CHECK_RUN && sweep_valid_q && sweep_last_q;

  // Entry 30 is still in the sum stage unless a read held the sweep between
  // the two
  assign check_left = check_room_q - room_t'({1'b0, sum_valid_q ? sum_check_term : '0}) -
      room_t'({1'b0, check_terms});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= CHECK_IDLE;
      check_done_q  <= 1'b0;
      check_fits_q  <= 1'b0;
    end else begin
      check_done_q <= check_last;
      if (check_last) begin
        check_fits_q <= !check_left[SUM_W];
      end
      case (check_state_q)
        CHECK_IDLE: begin
          if (csr_adm_check) begin
            check_state_q <= CHECK_WAIT;
          end
        end
        CHECK_WAIT: begin
          if (check_first) begin
            check_state_q <= CHECK_RUN;
          end
        end
        CHECK_RUN: begin
          if (check_last) begin
            check_state_q <= CHECK_DONE;
          end
        end
        CHECK_DONE: begin
          if (!csr_adm_check) begin
            check_state_q <= CHECK_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (check_first) begin
      check_room_q <= room_t'(NUM_CELLS);
    end else if (check_state_q == CHECK_RUN && sum_valid_q) begin
      check_room_q <= check_room_q - room_t'(sum_check_term);
    end
  end

  assign adm_csr_check_done = check_done_q;
  assign adm_csr_check_fits = check_fits_q;

  // High-water marks
  brl_tm_admit_peak #(
      .RAM_FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_peak (
      .clk                 (clk),
      .rst_n               (rst_n),
      .queue_admit_write   (queue_admit_write),
      .pair_admit_write    (pair_admit_write),
      .decide_queue_q      (decide_queue_q),
      .decide_pair_q       (decide_pair_q),
      .queue_admit_after   (queue_admit_after),
      .pair_admit_after    (pair_admit_after),
      .shared_used_q       (shared_used_q),
      .cells_used_q        (cells_used_q),
      .csr_adm_occ_read    (csr_adm_occ_read),
      .occ_index           (csr_adm_occ_addr[QUEUE_W-1:0]),
      .csr_adm_peak_clear  (csr_adm_peak_clear),
      .queue_peak_occ      (queue_peak_occ),
      .pair_peak_occ       (pair_peak_occ),
      .queue_peak_occ_set_q(queue_peak_occ_set_q),
      .pair_peak_occ_set_q (pair_peak_occ_set_q),
      .shared_peak_q       (shared_peak_q),
      .cells_peak_q        (cells_peak_q)
  );

  // Occupancy read data
  // The global counts are taken in the clock of the read, like the RAMs.
  always_comb begin
    case (csr_adm_occ_addr[QUEUE_W-1:0])
      OCC_SHARED_POOL: global_occ = OCC_DATA_W'(shared_pool_q);
      OCC_SHARED_USED: global_occ = OCC_DATA_W'(shared_used_q);
      OCC_CELLS_USED:  global_occ = OCC_DATA_W'(cells_used_q);
      OCC_SHARED_PEAK: global_occ = OCC_DATA_W'(shared_peak_q);
      OCC_CELLS_PEAK:  global_occ = OCC_DATA_W'(cells_peak_q);
      default:         global_occ = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (csr_adm_occ_read) begin
      global_occ_q <= global_occ;
    end
  end

  // Counts read as zero until the counter RAMs are cleared after reset
  always_comb begin
    case (occ_region_q)
      OCC_QUEUE:
      adm_csr_occ_data = occ_ready_q ? {FIELD_W'(scan_queue.shared), FIELD_W'(scan_queue.min)} : '0;
      OCC_QUEUE_PEAK: adm_csr_occ_data = queue_peak_occ_set_q ? OCC_DATA_W'(queue_peak_occ) : '0;
      OCC_PAIR:
      adm_csr_occ_data = occ_ready_q ? {FIELD_W'(scan_pair.shared), FIELD_W'(scan_pair.reserve)} : '0;
      OCC_PAIR_HEADROOM: adm_csr_occ_data = occ_ready_q ? OCC_DATA_W'(scan_pair.headroom) : '0;
      OCC_PAIR_PEAK: adm_csr_occ_data = pair_peak_occ_set_q ? OCC_DATA_W'(pair_peak_occ) : '0;
      OCC_GLOBAL: adm_csr_occ_data = global_occ_q;
      default: adm_csr_occ_data = '0;
    endcase
  end

endmodule
