// Longest run of free granules in a page free map, and where it starts
module brl_alloc_run
  import brl_pkg::*;
#(
    localparam int OFFSET_W = $clog2(PAGE_GRANULES),
    localparam int LEVELS   = $clog2(PAGE_GRANULES),
    localparam int SPLIT    = LEVELS / 2 + 1
) (
    input logic clk,

    input logic [PAGE_GRANULES-1:0] free_map,

    output logic [ CLASS_W-1:0] longest_q,
    output logic [OFFSET_W-1:0] longest_position_q
);

  if (PAGE_GRANULES != 2 ** LEVELS) begin : g_page_check
    $error("the page must hold a power of two granules");
  end

  // Every level halves the segment count. A segment keeps the run at its low
  // end, the run at its high end and its longest run with the start. Segment
  // registers sit after level SPLIT, and the result follows the map by two
  // clocks.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int SEGMENTS = PAGE_GRANULES >> level;
    localparam int RUN_W = level + 1;
    localparam int HALF = 2 ** level / 2;

    // verilator lint_off UNUSEDSIGNAL
    // The end runs of the last level are never read.
    logic [SEGMENTS-1:0][   RUN_W-1:0] low_run;
    logic [SEGMENTS-1:0][   RUN_W-1:0] high_run;
    // verilator lint_on UNUSEDSIGNAL
    logic [SEGMENTS-1:0][   RUN_W-1:0] best_run;
    logic [SEGMENTS-1:0][OFFSET_W-1:0] best_position;

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < SEGMENTS; i++) begin : g_bit
        assign low_run[i]       = free_map[i];
        assign high_run[i]      = free_map[i];
        assign best_run[i]      = free_map[i];
        assign best_position[i] = OFFSET_W'(i);
      end
    end else begin : g_merge
      logic [SEGMENTS-1:0][   RUN_W-1:0] low_run_d;
      logic [SEGMENTS-1:0][   RUN_W-1:0] high_run_d;
      logic [SEGMENTS-1:0][   RUN_W-1:0] best_run_d;
      logic [SEGMENTS-1:0][OFFSET_W-1:0] best_position_d;

      for (genvar i = 0; i < SEGMENTS; i++) begin : g_segment
        localparam int MIDDLE = (2 * i + 1) * HALF;

        logic [   RUN_W-2:0] low_a;
        logic [   RUN_W-2:0] high_a;
        logic [   RUN_W-2:0] best_a;
        logic [   RUN_W-2:0] low_b;
        logic [   RUN_W-2:0] high_b;
        logic [   RUN_W-2:0] best_b;
        logic                whole_a;
        logic                whole_b;
        logic [   RUN_W-1:0] across;
        logic [   RUN_W-1:0] lower_run;
        logic [OFFSET_W-1:0] lower_position;

        assign low_a   = g_level[level-1].low_run[2*i];
        assign high_a  = g_level[level-1].high_run[2*i];
        assign best_a  = g_level[level-1].best_run[2*i];
        assign low_b   = g_level[level-1].low_run[2*i+1];
        assign high_b  = g_level[level-1].high_run[2*i+1];
        assign best_b  = g_level[level-1].best_run[2*i+1];
        assign whole_a = low_a[RUN_W-2];
        assign whole_b = low_b[RUN_W-2];
        assign across  = RUN_W'(high_a) + RUN_W'(low_b);

        // Ties go to the lowest start
        always_comb begin
          if (RUN_W'(best_a) >= across) begin
            lower_run = RUN_W'(best_a);
            lower_position = g_level[level-1].best_position[2*i];
          end else begin
            lower_run = across;
            lower_position = OFFSET_W'(MIDDLE - int'(high_a));
          end
        end

        assign low_run_d[i] = whole_a ? RUN_W'(low_a) + RUN_W'(low_b) : RUN_W'(low_a);
        assign high_run_d[i] = whole_b ? RUN_W'(high_b) + RUN_W'(high_a) : RUN_W'(high_b);
        assign best_run_d[i] = RUN_W'(best_b) > lower_run ? RUN_W'(best_b) : lower_run;
        assign best_position_d[i] = RUN_W'(best_b) > lower_run
            ? g_level[level-1].best_position[2*i+1] : lower_position;
      end

      if (level == SPLIT) begin : g_stage
        always_ff @(posedge clk) begin
          low_run       <= low_run_d;
          high_run      <= high_run_d;
          best_run      <= best_run_d;
          best_position <= best_position_d;
        end
      end else begin : g_pass
        assign low_run       = low_run_d;
        assign high_run      = high_run_d;
        assign best_run      = best_run_d;
        assign best_position = best_position_d;
      end
    end
  end

  // Result register
  always_ff @(posedge clk) begin
    longest_q          <= CLASS_W'(g_level[LEVELS].best_run[0]);
    longest_position_q <= g_level[LEVELS].best_position[0];
  end

endmodule
