// Lane-written RAM built from one brl_ram_1rw per lane
module brl_ram_lanes #(
    parameter int DEPTH = 1024,
    parameter int LANES = 4,
    parameter int LANE_WIDTH = 20,
    localparam int AW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                             clk,
    input  logic                             en,
    input  logic [LANES-1:0]                 lane_we,
    input  logic [   AW-1:0]                 addr,
    input  logic [LANES-1:0][LANE_WIDTH-1:0] wdata,
    output logic [LANES-1:0][LANE_WIDTH-1:0] rdata
);

  logic read;

  // A write enables only the lanes it writes, and the other lanes keep the
  // read data of their last access.
  assign read = ~|lane_we;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    brl_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(LANE_WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en & (read | lane_we[lane])),
        .we   (lane_we[lane]),
        .addr (addr),
        .wdata(wdata[lane]),
        .rdata(rdata[lane])
    );
  end

endmodule
