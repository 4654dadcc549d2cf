// Assertions for brl_tm_admit
module brl_tm_admit_chk
  import brl_tm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic        [NUM_PORTS-1:0]                  ing_adm_req_valid,
    input admit_req_t  [NUM_PORTS-1:0]                  ing_adm_req,
    input logic        [NUM_PORTS-1:0]                  adm_ing_req_ready,
    input logic        [NUM_PORTS-1:0]                  adm_ing_resp_valid,
    input admit_resp_t [NUM_PORTS-1:0]                  adm_ing_resp,
    input logic        [NUM_PORTS-1:0]                  ing_adm_rel_valid,
    input release_t    [NUM_PORTS-1:0]                  ing_adm_rel,
    input logic        [NUM_PORTS-1:0]                  adm_ing_rel_ready,
    input logic        [NUM_PORTS-1:0]                  egr_adm_rel_valid,
    input release_t    [NUM_PORTS-1:0]                  egr_adm_rel,
    input logic        [NUM_PORTS-1:0]                  adm_egr_rel_ready,
    input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff,

    input logic                     csr_adm_occ_read,
    input logic                     csr_adm_check,
    input logic       [CLASS_W-1:0] csr_adm_check_class,
    input class_cfg_t               csr_adm_check_cfg,
    input logic                     adm_csr_check_done,

    input logic     [CELL_COUNT_W-1:0] shared_used_q,
    input logic     [CELL_COUNT_W-1:0] cells_used_q,
    input logic                        release_valid_q,
    input release_t                    release_q,
    input logic                        sweep_valid_q,
    input logic     [     QUEUE_W-1:0] sweep_pair_q,
    input logic                        sum_valid_q,
    input logic                        sum_last_q
);

  localparam int NUM_PAIRS = NUM_PORTS * NUM_CLASSES;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Requests and releases from the ports
  logic [NUM_PORTS-1:0] request_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open_q <= '0;
    end else begin
      request_open_q <= (request_open_q | (ing_adm_req_valid & adm_ing_req_ready)) &
          ~adm_ing_resp_valid;
    end
  end

  admit_one_accept :
  assert property ($onehot0(adm_ing_req_ready));
  admit_ready_with_valid :
  assert property ((adm_ing_req_ready & ~ing_adm_req_valid) == '0);
  admit_one_release :
  assert property ($onehot0({adm_egr_rel_ready, adm_ing_rel_ready}));
  admit_release_ready_with_valid :
  assert property (({adm_egr_rel_ready, adm_ing_rel_ready} &
                    ~{egr_adm_rel_valid, ing_adm_rel_valid}) == '0);
  admit_response_one_hot :
  assert property ($onehot0(adm_ing_resp_valid));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    admit_request_held :
    assert property (ing_adm_req_valid[port] && !adm_ing_req_ready[port] |=>
        ing_adm_req_valid[port] && $stable(
        ing_adm_req[port]
    ));
    admit_request_one_open :
    assert property (request_open_q[port] |-> !ing_adm_req_valid[port]);
    admit_response_latency :
    assert property (ing_adm_req_valid[port] && adm_ing_req_ready[port] |=> ##1
        adm_ing_resp_valid[port]);
    admit_response_only_when_open :
    assert property (adm_ing_resp_valid[port] |-> request_open_q[port]);
    admit_release_held_ingress :
    assert property (ing_adm_rel_valid[port] && !adm_ing_rel_ready[port] |=>
        ing_adm_rel_valid[port] && $stable(
        ing_adm_rel[port]
    ));
    admit_release_held_egress :
    assert property (egr_adm_rel_valid[port] && !adm_egr_rel_ready[port] |=>
        egr_adm_rel_valid[port] && $stable(
        egr_adm_rel[port]
    ));
    admit_pool_of_mode :
    assert property (adm_ing_resp_valid[port] && adm_ing_resp[port].admit |->
        adm_ing_resp[port].lossless == (adm_ing_resp[port].pool inside {POOL_RESERVE,
                                                                         POOL_HEADROOM} ||
        (adm_ing_resp[port].pool == POOL_SHARED && adm_ing_resp[port].lossless)));
  end

  // No occupancy counter underflows
  // Shadow counts follow the answers and the release handshakes at the ports,
  // and every release must find the cells that it returns.
  int                                       shadow_min         [NUM_QUEUES];
  int                                       shadow_queue_shared[NUM_QUEUES];
  int                                       shadow_reserve     [ NUM_PAIRS];
  int                                       shadow_pair_shared [ NUM_PAIRS];
  int                                       shadow_headroom    [ NUM_PAIRS];
  admit_req_t                               request_open       [ NUM_PORTS];
  logic       [NUM_PORTS + NUM_PORTS - 1:0] release_taken;
  release_t   [NUM_PORTS + NUM_PORTS - 1:0] release_items;
  logic                                     release_underflow;

  assign release_taken = {
    egr_adm_rel_valid & adm_egr_rel_ready, ing_adm_rel_valid & adm_ing_rel_ready
  };
  assign release_items = {egr_adm_rel, ing_adm_rel};

  always_comb begin
    release_underflow = 1'b0;
    for (int source = 0; source < 2 * NUM_PORTS; source++) begin
      if (release_taken[source]) begin
        automatic
        int
        queue_index = int'(queue_of(
            release_items[source].egress_port, release_items[source].traffic_class
        ));
        automatic
        int
        pair_index = int'({
          release_items[source].ingress_port, release_items[source].traffic_class
        });
        automatic int cells = int'(release_items[source].cells);
        case (release_items[source].pool)
          POOL_MIN: release_underflow = shadow_min[queue_index] < cells;
          POOL_SHARED:
          release_underflow = shadow_queue_shared[queue_index] < cells ||
              shadow_pair_shared[pair_index] < cells;
          POOL_RESERVE: release_underflow = shadow_reserve[pair_index] < cells;
          default: release_underflow = shadow_headroom[pair_index] < cells;
        endcase
      end
    end
  end

  // Shadow counts, with an answer and a release of one counter in one clock
  // both applied
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_min = '{default: 0};
      shadow_queue_shared = '{default: 0};
      shadow_reserve = '{default: 0};
      shadow_pair_shared = '{default: 0};
      shadow_headroom = '{default: 0};
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (adm_ing_resp_valid[port] && adm_ing_resp[port].admit) begin
          automatic
          int
          queue_index = int'(queue_of(
              request_open[port].egress_port, request_open[port].traffic_class
          ));
          automatic int pair_index = int'({PORT_W'(port), request_open[port].traffic_class});
          automatic int cells = int'(request_open[port].cells);
          case (adm_ing_resp[port].pool)
            POOL_MIN: shadow_min[queue_index] += cells;
            POOL_SHARED: begin
              shadow_queue_shared[queue_index] += cells;
              shadow_pair_shared[pair_index] += cells;
            end
            POOL_RESERVE: shadow_reserve[pair_index] += cells;
            default: shadow_headroom[pair_index] += cells;
          endcase
        end
      end
      for (int source = 0; source < 2 * NUM_PORTS; source++) begin
        if (release_taken[source]) begin
          automatic
          int
          queue_index = int'(queue_of(
              release_items[source].egress_port, release_items[source].traffic_class
          ));
          automatic
          int
          pair_index = int'({
            release_items[source].ingress_port, release_items[source].traffic_class
          });
          automatic int cells = int'(release_items[source].cells);
          case (release_items[source].pool)
            POOL_MIN: shadow_min[queue_index] -= cells;
            POOL_SHARED: begin
              shadow_queue_shared[queue_index] -= cells;
              shadow_pair_shared[pair_index] -= cells;
            end
            POOL_RESERVE: shadow_reserve[pair_index] -= cells;
            default: shadow_headroom[pair_index] -= cells;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ing_adm_req_valid[port] && adm_ing_req_ready[port]) begin
        request_open[port] <= ing_adm_req[port];
      end
    end
  end

  admit_no_underflow_pools :
  assert property (!release_underflow);
  admit_no_underflow_shared :
  assert property (release_valid_q && release_q.pool == POOL_SHARED |->
      shared_used_q >= CELL_COUNT_W'(release_q.cells));
  admit_no_underflow_cells :
  assert property (release_valid_q |-> cells_used_q >= CELL_COUNT_W'(release_q.cells));

  // Reservations never exceed the buffer
  admit_cells_bound :
  assert property (cells_used_q <= CELL_COUNT_W'(NUM_CELLS));
  admit_shared_within_cells :
  assert property (shared_used_q <= cells_used_q);

  // xoff only for lossless classes
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    admit_xoff_lossless :
    assert property (xoff[pair/NUM_CLASSES][pair%NUM_CLASSES] |-> $past(
        cfg.class_cfg[pair%NUM_CLASSES].lossless
    ));
  end

  // Shared pool recompute
  // Software reads hold the sweep at most one clock in four. A pass then ends
  // at most 50 clocks after the one before, and the first within 96 clocks of
  // reset, which with the block's reset synchronizer and the read's own clock
  // is the 100 of a SHARED_POOL read after reset.
  localparam int PASS_BOUND = 50;
  localparam int FIRST_SUM_BOUND = 96;

  logic sum_seen_q;
  int   sum_clocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_seen_q   <= 1'b0;
      sum_clocks_q <= 0;
    end else if (sum_valid_q && sum_last_q) begin
      sum_seen_q   <= 1'b1;
      sum_clocks_q <= 0;
    end else begin
      sum_clocks_q <= sum_clocks_q + 1;
    end
  end

  admit_occ_read_spacing :
  assert property (csr_adm_occ_read |=> !csr_adm_occ_read ##1 !csr_adm_occ_read ##1
      !csr_adm_occ_read);
  admit_first_sum_bound :
  assert property (!sum_seen_q |-> sum_clocks_q < FIRST_SUM_BOUND);
  admit_pass_bound :
  assert property (sum_seen_q |-> sum_clocks_q < PASS_BOUND);

  // Class write check
  // The CSR applies the configuration in the clock of done, so the next pass
  // must reach the sweep stage at entry 0 no earlier than the clock after.
  admit_check_held :
  assert property (csr_adm_check && !adm_csr_check_done |=> csr_adm_check && $stable(
      csr_adm_check_class
  ) && $stable(
      csr_adm_check_cfg
  ));
  admit_check_done_pulse :
  assert property (adm_csr_check_done |-> csr_adm_check ##1 !adm_csr_check_done);
  admit_check_aligned :
  assert property (!(adm_csr_check_done && sweep_valid_q && sweep_pair_q == '0));

  // Coverage
  cov_admit_check_under_read :
  cover property (csr_adm_check && csr_adm_occ_read);
  cov_admit_headroom :
  cover property (adm_ing_resp_valid != '0 && adm_ing_resp[0].admit &&
      adm_ing_resp[0].pool == POOL_HEADROOM);
  cov_admit_xoff :
  cover property (xoff != '0);
  cov_admit_release_and_accept :
  cover property (adm_ing_req_ready != '0 && {adm_egr_rel_ready, adm_ing_rel_ready} != '0);

endmodule

bind brl_tm_admit brl_tm_admit_chk u_brl_tm_admit_chk (.*);
