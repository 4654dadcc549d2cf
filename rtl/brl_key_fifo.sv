// Result FIFO of brl_key, held in a one-port RAM. We write results into the
// RAM in pairs and read them back in pairs, so the one port carries a push and
// a pop in every clock. A lone result waits beside the RAM for its partner,
// and a few head flops give the result port its data in the clock it asks.
module brl_key_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 41,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               head_valid,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam int HEAD_DEPTH = 4;
  localparam int HEAD_AW = $clog2(HEAD_DEPTH);
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int PAIR_DEPTH = 1 << $clog2(DEPTH / 2 + 1);
  localparam int PAIR_AW = $clog2(PAIR_DEPTH);

  logic [       WIDTH-1:0]            head_q       [HEAD_DEPTH];
  logic [     HEAD_AW-1:0]            head_rd_q;
  logic [     HEAD_AW-1:0]            head_wr_q;
  logic [HEAD_COUNT_W-1:0]            head_count_q;
  logic [HEAD_COUNT_W-1:0]            head_left;
  logic [HEAD_COUNT_W-1:0]            head_after;
  logic [       WIDTH-1:0]            lone_q;
  logic                               lone_valid_q;
  logic [     PAIR_AW-1:0]            pair_wr_q;
  logic [     PAIR_AW-1:0]            pair_rd_q;
  logic [       PAIR_AW:0]            pair_count_q;
  logic                               pair_read_q;
  logic [     COUNT_W-1:0]            count_q;

  logic                               ram_idle;
  logic                               direct;
  logic [       WIDTH-1:0]            direct_data;
  logic                               pair_write;
  logic                               pair_read;
  logic [             1:0][WIDTH-1:0] pair_wdata;
  logic [             1:0][WIDTH-1:0] pair_rdata;

  // Routing between head, RAM and lone
  // The head flops hold the oldest results, then the RAM, then the lone one.
  assign ram_idle = (pair_count_q == '0) & ~pair_read_q;
  assign head_left = head_count_q - HEAD_COUNT_W'(pop);
  assign direct = ram_idle & (head_left != HEAD_COUNT_W'(HEAD_DEPTH)) & (lone_valid_q | push);
  assign direct_data = lone_valid_q ? lone_q : push_data;
  assign pair_write = ~direct & push & lone_valid_q;
  assign pair_wdata = {push_data, lone_q};
  assign head_after = head_left + (pair_read_q ? HEAD_COUNT_W'(2) : HEAD_COUNT_W'(direct));
  assign pair_read = ~pair_write & (pair_count_q != '0) & (head_after <= HEAD_COUNT_W'(HEAD_DEPTH - 2));

  brl_ram_1rw #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(2 * WIDTH)
  ) u_pairs (
      .clk  (clk),
      .en   (pair_write | pair_read),
      .we   (pair_write),
      .addr (pair_write ? pair_wr_q : pair_rd_q),
      .wdata(pair_wdata),
      .rdata(pair_rdata)
  );

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rd_q    <= '0;
      head_wr_q    <= '0;
      head_count_q <= '0;
      lone_valid_q <= 1'b0;
      pair_wr_q    <= '0;
      pair_rd_q    <= '0;
      pair_count_q <= '0;
      pair_read_q  <= 1'b0;
      count_q      <= '0;
    end else begin
      head_count_q <= head_after;
      if (pop) begin
        head_rd_q <= head_rd_q + 1'b1;
      end
      if (pair_read_q) begin
        head_wr_q <= head_wr_q + HEAD_AW'(2);
      end else if (direct) begin
        head_wr_q <= head_wr_q + 1'b1;
      end

      if (direct) begin
        lone_valid_q <= lone_valid_q & push;
      end else if (push) begin
        lone_valid_q <= ~lone_valid_q;
      end

      if (pair_write) begin
        pair_wr_q <= pair_wr_q + 1'b1;
      end
      if (pair_read) begin
        pair_rd_q <= pair_rd_q + 1'b1;
      end
      if (pair_write != pair_read) begin
        pair_count_q <= pair_write ? pair_count_q + 1'b1 : pair_count_q - 1'b1;
      end
      pair_read_q <= pair_read;

      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Lone result
  always_ff @(posedge clk) begin
    if (push) begin
      lone_q <= push_data;
    end
  end

  // Head flops
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < HEAD_DEPTH; entry++) begin
      if (pair_read_q && head_wr_q == HEAD_AW'(entry)) begin
        head_q[entry] <= pair_rdata[0];
      end else if (pair_read_q && head_wr_q + 1'b1 == HEAD_AW'(entry)) begin
        head_q[entry] <= pair_rdata[1];
      end else if (direct && head_wr_q == HEAD_AW'(entry)) begin
        head_q[entry] <= direct_data;
      end
    end
  end

  // FIFO outputs
  assign pop_data   = head_q[head_rd_q];
  assign head_valid = head_count_q != '0;
  assign empty      = count_q == '0;
  assign full       = count_q == COUNT_W'(DEPTH);
  assign count      = count_q;

endmodule
