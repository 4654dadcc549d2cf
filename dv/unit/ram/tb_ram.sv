// Unit testbench for brl_ram_1rw, run with and without the macro tiling
module tb_ram;

  localparam int NUM_RAMS = 10;
  localparam int DEPTHS[NUM_RAMS] = '{128, 4096, 512, 8192, 1024, 100, 64, 1024, 256, 1024};
  localparam int WIDTHS[NUM_RAMS] = '{706, 81, 38, 20, 644, 50, 64, 81, 30, 8};
  localparam int MAX_W = 706;
  localparam int MAX_AW = 13;
  localparam int CYCLES = 40_000;

  logic              clk;
  logic              en        [NUM_RAMS];
  logic              we        [NUM_RAMS];
  logic [MAX_AW-1:0] addr      [NUM_RAMS];
  logic [ MAX_W-1:0] wdata     [NUM_RAMS];
  logic [ MAX_W-1:0] rdata     [NUM_RAMS];
  logic [ MAX_W-1:0] expected  [NUM_RAMS];
  logic              check_read[NUM_RAMS];
  logic              check_hold[NUM_RAMS];
  logic [ MAX_W-1:0] last_rdata[NUM_RAMS];
  int                errors;
  int                reads;

  typedef logic [MAX_W-1:0] word_t;
  word_t model[NUM_RAMS][int];

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    localparam int AW = $clog2(DEPTHS[ram]);
    logic [WIDTHS[ram]-1:0] ram_rdata;

    brl_ram_1rw #(
        .DEPTH(DEPTHS[ram]),
        .WIDTH(WIDTHS[ram])
    ) u_ram (
        .clk  (clk),
        .en   (en[ram]),
        .we   (we[ram]),
        .addr (addr[ram][AW-1:0]),
        .wdata(wdata[ram][WIDTHS[ram]-1:0]),
        .rdata(ram_rdata)
    );

    assign rdata[ram] = MAX_W'(ram_rdata);
  end

  function automatic word_t random_word(int width);
    word_t value;
    for (int i = 0; i < MAX_W; i += 32) value[i+:32] = $urandom;
    for (int i = width; i < MAX_W; i++) value[i] = 1'b0;
    return value;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random accesses, with the reference updated at the same edge
  always @(posedge clk) check_and_drive();

  task automatic check_and_drive();
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      if (check_read[ram]) begin
        reads++;
        if (rdata[ram] !== expected[ram]) begin
          errors++;
          if (errors < 10)
            $display("ERROR ram %0d: read %h, expected %h", ram, rdata[ram], expected[ram]);
        end
      end else if (check_hold[ram] && rdata[ram] !== last_rdata[ram]) begin
        errors++;
        if (errors < 10) $display("ERROR ram %0d: read data did not hold", ram);
      end
      check_read[ram] = 1'b0;
      check_hold[ram] = 1'b0;
      if (en[ram] && !we[ram]) begin
        check_read[ram] = 1'b1;
        expected[ram]   = model[ram].exists(int'(addr[ram])) ? model[ram][int'(addr[ram])] : 'x;
        if (!model[ram].exists(int'(addr[ram]))) check_read[ram] = 1'b0;
      end else if (!en[ram]) begin
        check_hold[ram] = 1'b1;
        last_rdata[ram] = rdata[ram];
      end
      if (en[ram] && we[ram]) model[ram][int'(addr[ram])] = wdata[ram];
      en[ram]    <= $urandom_range(99) < 70;
      we[ram]    <= $urandom_range(99) < 40;
      addr[ram]  <= MAX_AW'($urandom_range(DEPTHS[ram] - 1));
      wdata[ram] <= random_word(WIDTHS[ram]);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    reads  = 0;
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      en[ram] = 1'b0;
      we[ram] = 1'b0;
      addr[ram] = '0;
      wdata[ram] = '0;
      check_read[ram] = 1'b0;
      check_hold[ram] = 1'b0;
    end
    repeat (CYCLES) @(posedge clk);
    $display("tb_ram: %0d checked reads, %0d errors", reads, errors);
    if (errors == 0 && reads > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
