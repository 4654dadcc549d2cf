// High-water marks of brl_tm_admit, per queue, per ingress pair and of the
// global counts. Each peak RAM has a copy for the occupancy reads, and a set
// bit per entry lets a peak clear take effect in one clock.
module brl_tm_admit_peak
  import brl_tm_pkg::*;
#(
    parameter int RAM_FLOP_LIMIT_BITS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic queue_admit_write,
    input logic pair_admit_write,
    input logic [QUEUE_W-1:0] decide_queue_q,
    input logic [QUEUE_W-1:0] decide_pair_q,
    input queue_count_t queue_admit_after,
    input pair_count_t pair_admit_after,
    input logic [CELL_COUNT_W-1:0] shared_used_q,
    input logic [CELL_COUNT_W-1:0] cells_used_q,
    input logic csr_adm_occ_read,
    input logic [QUEUE_W-1:0] occ_index,
    input logic csr_adm_peak_clear,
    output logic [CELL_COUNT_W-1:0] queue_peak_occ,
    output logic [CELL_COUNT_W-1:0] pair_peak_occ,
    output logic queue_peak_occ_set_q,
    output logic pair_peak_occ_set_q,
    output logic [CELL_COUNT_W-1:0] shared_peak_q,
    output logic [CELL_COUNT_W-1:0] cells_peak_q
);

  localparam int NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int COUNT_W = CELL_COUNT_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [QUEUE_W-1:0] index_t;

  function automatic count_t larger(input count_t first, input count_t second);
    return first > second ? first : second;
  endfunction

  // Peak pipeline
  logic                          peak_queue_valid_q;
  index_t                        peak_queue_q;
  queue_count_t                  peak_queue_count_q;
  logic                          peak_pair_valid_q;
  index_t                        peak_pair_q;
  pair_count_t                   peak_pair_count_q;
  logic                          peak_queue_check_q;
  index_t                        peak_queue_check_index_q;
  count_t                        peak_queue_total_q;
  logic                          peak_pair_check_q;
  index_t                        peak_pair_check_index_q;
  count_t                        peak_pair_total_q;
  count_t                        queue_peak_read;
  count_t                        pair_peak_read;
  count_t                        queue_peak_old;
  count_t                        pair_peak_old;
  logic                          queue_peak_write;
  count_t                        queue_peak_value;
  logic                          pair_peak_write;
  count_t                        pair_peak_value;
  logic                          queue_peak_last_write_q;
  index_t                        queue_peak_last_index_q;
  count_t                        queue_peak_last_value_q;
  logic                          pair_peak_last_write_q;
  index_t                        pair_peak_last_index_q;
  count_t                        pair_peak_last_value_q;
  logic         [NUM_QUEUES-1:0] queue_peak_set_q;
  logic         [ NUM_PAIRS-1:0] pair_peak_set_q;
  logic                          global_peak_check_q;

  // High-water marks
  // Each admission's queue and pair totals are compared with the stored peak
  // two clocks later. The peak written in the clock before is forwarded,
  // because the RAM read for the next admission missed it. A clear drops the
  // admissions of the two clocks before it and keeps the one in its own
  // clock, and the global marks below do the same.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_queue_valid_q <= 1'b0;
      peak_pair_valid_q  <= 1'b0;
      peak_queue_check_q <= 1'b0;
      peak_pair_check_q  <= 1'b0;
    end else begin
      peak_queue_valid_q <= queue_admit_write;
      peak_pair_valid_q  <= pair_admit_write;
      peak_queue_check_q <= peak_queue_valid_q && !csr_adm_peak_clear;
      peak_pair_check_q  <= peak_pair_valid_q && !csr_adm_peak_clear;
    end
  end

  always_ff @(posedge clk) begin
    peak_queue_q <= decide_queue_q;
    peak_queue_count_q <= queue_admit_after;
    peak_pair_q <= decide_pair_q;
    peak_pair_count_q <= pair_admit_after;
    peak_queue_check_index_q <= peak_queue_q;
    peak_queue_total_q <= peak_queue_count_q.min + peak_queue_count_q.shared;
    peak_pair_check_index_q <= peak_pair_q;
    peak_pair_total_q <= peak_pair_count_q.reserve + peak_pair_count_q.shared +
        peak_pair_count_q.headroom;
  end

  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          (COUNT_W),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_peak (
      .clk       (clk),
      .read_en   (peak_queue_valid_q),
      .read_addr (peak_queue_q),
      .read_data (queue_peak_read),
      .write_en  (queue_peak_write),
      .write_addr(peak_queue_check_index_q),
      .write_data(queue_peak_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          (COUNT_W),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_peak (
      .clk       (clk),
      .read_en   (peak_pair_valid_q),
      .read_addr (peak_pair_q),
      .read_data (pair_peak_read),
      .write_en  (pair_peak_write),
      .write_addr(peak_pair_check_index_q),
      .write_data(pair_peak_value)
  );

  // Copies for the occupancy reads
  brl_ram_1r1w #(
      .DEPTH          (NUM_QUEUES),
      .WIDTH          (COUNT_W),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_queue_peak_copy (
      .clk       (clk),
      .read_en   (csr_adm_occ_read),
      .read_addr (occ_index),
      .read_data (queue_peak_occ),
      .write_en  (queue_peak_write),
      .write_addr(peak_queue_check_index_q),
      .write_data(queue_peak_value)
  );

  brl_ram_1r1w #(
      .DEPTH          (NUM_PAIRS),
      .WIDTH          (COUNT_W),
      .FLOP_LIMIT_BITS(RAM_FLOP_LIMIT_BITS)
  ) u_pair_peak_copy (
      .clk       (clk),
      .read_en   (csr_adm_occ_read),
      .read_addr (occ_index),
      .read_data (pair_peak_occ),
      .write_en  (pair_peak_write),
      .write_addr(peak_pair_check_index_q),
      .write_data(pair_peak_value)
  );

  always_comb begin
    queue_peak_old = queue_peak_set_q[peak_queue_check_index_q] ? queue_peak_read : '0;
    if (queue_peak_last_write_q && queue_peak_last_index_q == peak_queue_check_index_q) begin
      queue_peak_old = queue_peak_last_value_q;
    end
    pair_peak_old = pair_peak_set_q[peak_pair_check_index_q] ? pair_peak_read : '0;
    if (pair_peak_last_write_q && pair_peak_last_index_q == peak_pair_check_index_q) begin
      pair_peak_old = pair_peak_last_value_q;
    end
  end

  assign queue_peak_write = peak_queue_check_q && !csr_adm_peak_clear;
  assign queue_peak_value = larger(queue_peak_old, peak_queue_total_q);
  assign pair_peak_write  = peak_pair_check_q && !csr_adm_peak_clear;
  assign pair_peak_value  = larger(pair_peak_old, peak_pair_total_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_peak_set_q <= '0;
      pair_peak_set_q <= '0;
      queue_peak_last_write_q <= 1'b0;
      pair_peak_last_write_q <= 1'b0;
      queue_peak_occ_set_q <= 1'b0;
      pair_peak_occ_set_q <= 1'b0;
      shared_peak_q <= '0;
      cells_peak_q <= '0;
      global_peak_check_q <= 1'b0;
    end else begin
      queue_peak_last_write_q <= queue_peak_write;
      pair_peak_last_write_q  <= pair_peak_write;
      global_peak_check_q     <= queue_admit_write || pair_admit_write;
      if (csr_adm_occ_read) begin
        queue_peak_occ_set_q <= queue_peak_set_q[occ_index];
        pair_peak_occ_set_q  <= pair_peak_set_q[occ_index];
      end
      if (csr_adm_peak_clear) begin
        queue_peak_set_q <= '0;
        pair_peak_set_q <= '0;
        shared_peak_q <= '0;
        cells_peak_q <= '0;
      end else begin
        if (queue_peak_write) begin
          queue_peak_set_q[peak_queue_check_index_q] <= 1'b1;
        end
        if (pair_peak_write) begin
          pair_peak_set_q[peak_pair_check_index_q] <= 1'b1;
        end
        // shared_used_q and cells_used_q hold an admission's result in the
        // clock after it. Sampling them in any other clock would load cells
        // that were admitted before a clear.
        if (global_peak_check_q) begin
          shared_peak_q <= larger(shared_peak_q, shared_used_q);
          cells_peak_q  <= larger(cells_peak_q, cells_used_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    queue_peak_last_index_q <= peak_queue_check_index_q;
    queue_peak_last_value_q <= queue_peak_value;
    pair_peak_last_index_q  <= peak_pair_check_index_q;
    pair_peak_last_value_q  <= pair_peak_value;
  end
endmodule
