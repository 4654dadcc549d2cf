// One-port RAM wrapper: whole-word write, read data in the next clock
module brl_ram_1rw #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    localparam int AW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Storage array. Read data is a plain register, so it holds between reads.
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_q[addr] <= wdata;
      end else begin
        rdata <= mem_q[addr];
      end
    end
  end

endmodule
