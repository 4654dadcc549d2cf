// Unit testbench of brl_tm_buf against a model of cell ownership and contents

// The model runs procedural code with blocking updates
/* verilator lint_off BLKSEQ */

module tb_buf;
  import brl_tm_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int RATE_CYCLES = 20000;
  localparam int RESET_AT = 15000;
  localparam int RESET_CYCLES = 3;
  localparam int INIT_LIMIT = BANK_CELLS + 8;
  localparam int MAX_REPORTS = 20;
  localparam int VISIBLE_LAG = 4;
  localparam int RING = 16;

  // Traffic modes
  localparam int MODE_RANDOM = 0;
  localparam int MODE_RATE = 1;
  localparam int MODE_DRAIN = 2;
  localparam int MODE_SHORT = 3;
  localparam int MODE_SINGLE = 4;

  // Writer states
  localparam int WRITER_IDLE = 0;
  localparam int WRITER_REQUEST = 1;
  localparam int WRITER_HOLD = 2;
  localparam int WRITER_REPLAY = 3;

  // Reader states
  localparam int READER_IDLE = 0;
  localparam int READER_REQUEST = 1;
  localparam int READER_LINK = 2;

  typedef struct {
    int     cells[$];
    int     final_beat;
    longint ready_cycle;
  } packet_t;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    buf_init_done;
  logic        [NUM_PORTS-1:0]             ing_buf_wr_valid;
  cell_write_t [NUM_PORTS-1:0]             ing_buf_wr;
  logic        [NUM_PORTS-1:0]             buf_ing_wr_grant;
  cell_ptr_t   [NUM_PORTS-1:0]             buf_ing_wr_ptr;
  logic        [NUM_PORTS-1:0][DATA_W-1:0] ing_buf_wr_data;
  logic        [NUM_PORTS-1:0]             ing_buf_free_valid;
  cell_ptr_t   [NUM_PORTS-1:0]             ing_buf_free_ptr;
  logic        [NUM_PORTS-1:0]             buf_ing_free_ready;
  logic        [NUM_PORTS-1:0]             egr_buf_rd_valid;
  cell_read_t  [NUM_PORTS-1:0]             egr_buf_rd;
  logic        [NUM_PORTS-1:0]             buf_egr_rd_grant;
  cell_ptr_t   [NUM_PORTS-1:0]             buf_egr_rd_link;
  logic        [NUM_PORTS-1:0]             buf_egr_rd_data_valid;
  logic        [NUM_PORTS-1:0][DATA_W-1:0] buf_egr_rd_data;

  longint                                  cycle;
  int                                      errors;
  int                                      seed;
  int                                      mode;
  bit                                      in_reset;

  // Model of every cell
  bit                                      owned                 [NUM_CELLS];
  int                                      cell_salt             [NUM_CELLS];
  int                                      cell_beats            [NUM_CELLS];
  int                                      salt_next;
  packet_t                                 ready_packets         [        $];
  packet_t                                 flow_packets          [NUM_PORTS] [   $];

  // Writers
  int                                      writer_state          [NUM_PORTS];
  int                                      writer_cells          [NUM_PORTS];
  int                                      writer_done           [NUM_PORTS];
  int                                      writer_final_beat     [NUM_PORTS];
  bit                                      writer_abort          [NUM_PORTS];
  int                                      writer_wait           [NUM_PORTS];
  int                                      writer_prev           [NUM_PORTS];
  longint                                  writer_bus_free       [NUM_PORTS];
  packet_t                                 writer_packet         [NUM_PORTS];
  bit                                      data_due              [NUM_PORTS] [RING];
  logic        [   DATA_W-1:0]             data_beat             [NUM_PORTS] [RING];

  // Readers
  int                                      reader_state          [NUM_PORTS];
  packet_t                                 reader_packet         [NUM_PORTS];
  int                                      reader_cell           [NUM_PORTS];
  int                                      reader_wait           [NUM_PORTS];
  longint                                  reader_grant_at       [NUM_PORTS];
  longint                                  reader_free_at        [NUM_PORTS];
  bit                                      expect_due            [NUM_PORTS] [RING];
  logic        [   DATA_W-1:0]             expect_beat           [NUM_PORTS] [RING];

  // Figures
  longint                                  write_grants;
  longint                                  write_waits;
  longint                                  rate_write_grants;
  longint                                  rate_write_waits;
  longint                                  rate_read_grants;
  longint                                  rate_read_losses;
  longint                                  long_losses;
  longint                                  long_reads;
  longint                                  total_waits;
  longint                                  read_grants;
  longint                                  replays;
  longint                                  packets_read;
  int                                      init_clocks;
  bit                                      readers_paused;
  int                                      max_spread;
  longint                                  full_waits;
  longint                                  single_writes;
  longint                                  single_write_waits;
  longint                                  single_reads;
  longint                                  single_read_holds;

  brl_tm_buf u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .buf_init_done        (buf_init_done),
      .ing_buf_wr_valid     (ing_buf_wr_valid),
      .ing_buf_wr           (ing_buf_wr),
      .buf_ing_wr_grant     (buf_ing_wr_grant),
      .buf_ing_wr_ptr       (buf_ing_wr_ptr),
      .ing_buf_wr_data      (ing_buf_wr_data),
      .ing_buf_free_valid   (ing_buf_free_valid),
      .ing_buf_free_ptr     (ing_buf_free_ptr),
      .buf_ing_free_ready   (buf_ing_free_ready),
      .egr_buf_rd_valid     (egr_buf_rd_valid),
      .egr_buf_rd           (egr_buf_rd),
      .buf_egr_rd_grant     (buf_egr_rd_grant),
      .buf_egr_rd_link      (buf_egr_rd_link),
      .buf_egr_rd_data_valid(buf_egr_rd_data_valid),
      .buf_egr_rd_data      (buf_egr_rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string what);
    if (errors < MAX_REPORTS) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
    errors++;
  endfunction

  function automatic int flat(input cell_ptr_t ptr);
    return int'(ptr);
  endfunction

  function automatic logic [DATA_W-1:0] beat_data(input int salt, input int beat);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = 32'(salt) * 32'h9E37_79B1 + 32'(word) * 32'h0100_0193 + 32'(beat) * 32'h7F4A_7C15;
    end
    return data;
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Packet shapes: mostly short, some long, a few of the largest size
  function automatic int packet_cells();
    int pick;
    pick = $urandom % 100;
    if (mode == MODE_RATE) begin
      return 8 + $urandom % 65;
    end
    if (mode == MODE_SHORT) begin
      return 2;
    end
    if (mode == MODE_SINGLE) begin
      return 1;
    end
    if (pick < 60) begin
      return 1 + $urandom % 3;
    end else if (pick < 95) begin
      return 4 + $urandom % 12;
    end
    return MAX_PACKET_CELLS;
  endfunction

  function automatic void model_reset();
    for (int index = 0; index < NUM_CELLS; index++) begin
      owned[index] = 1'b0;
    end
    ready_packets.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      flow_packets[port].delete();
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      writer_state[port] = WRITER_IDLE;
      writer_wait[port] = 0;
      writer_bus_free[port] = 0;
      writer_packet[port].cells.delete();
      reader_state[port] = READER_IDLE;
      reader_wait[port] = 0;
      reader_free_at[port] = 0;
      for (int slot = 0; slot < RING; slot++) begin
        data_due[port][slot]   = 1'b0;
        expect_due[port][slot] = 1'b0;
      end
    end
  endfunction

  // Writers
  // A writer asks for one cell at a time, drives its beats from two clocks
  // after the grant and asks again no earlier than its last beat allows. An
  // aborted packet is replayed into the free lists one pointer per clock.
  task automatic writers_step();
    longint now;
    int slot;
    now = cycle;
    for (int port = 0; port < NUM_PORTS; port++) begin
      // Observed in this clock
      if (ing_buf_wr_valid[port]) begin
        if (buf_ing_wr_grant[port]) begin
          int ptr;
          ptr = flat(buf_ing_wr_ptr[port]);
          write_grants++;
          if (mode == MODE_RATE || mode == MODE_SHORT) rate_write_grants++;
          if (mode == MODE_SINGLE) single_writes++;
          if (owned[ptr]) begin
            fail($sformatf("port %0d given cell %0d, which is in use", port, ptr));
          end
          owned[ptr] = 1'b1;
          cell_salt[ptr] = salt_next++;
          cell_beats[ptr] = int'(ing_buf_wr[port].last_beat) + 1;
          for (int beat = 0; beat < cell_beats[ptr]; beat++) begin
            slot = int'((now + longint'(WR_DATA_LAG) + longint'(beat)) % longint'(RING));
            data_due[port][slot] = 1'b1;
            data_beat[port][slot] = beat_data(cell_salt[ptr], beat);
          end
          writer_packet[port].cells.push_back(ptr);
          writer_prev[port] = ptr;
          writer_done[port]++;
          writer_wait[port] = int'(ing_buf_wr[port].last_beat) + 1;
          writer_bus_free[port] = now + longint'(ing_buf_wr[port].last_beat) + 1;
          writer_state[port] = WRITER_HOLD;
          if (writer_done[port] == writer_cells[port]) begin
            if (writer_abort[port]) begin
              writer_state[port] = WRITER_REPLAY;
            end else begin
              writer_packet[port].final_beat  = writer_final_beat[port];
              writer_packet[port].ready_cycle = now + longint'(VISIBLE_LAG);
              if (mode == MODE_RANDOM) begin
                ready_packets.push_back(writer_packet[port]);
              end else begin
                flow_packets[port].push_back(writer_packet[port]);
              end
              writer_packet[port].cells.delete();
            end
          end
        end else begin
          write_waits++;
          if (mode == MODE_RATE || mode == MODE_SHORT) rate_write_waits++;
          if (mode == MODE_SINGLE) single_write_waits++;
        end
      end
      if (ing_buf_free_valid[port] && buf_ing_free_ready[port]) begin
        int ptr;
        ptr = flat(ing_buf_free_ptr[port]);
        if (!owned[ptr]) begin
          fail($sformatf("port %0d replayed cell %0d, which is free", port, ptr));
        end
        owned[ptr] = 1'b0;
        replays++;
        void'(writer_packet[port].cells.pop_front());
        if (writer_packet[port].cells.size() == 0) begin
          writer_state[port] = WRITER_IDLE;
        end
      end

      // Next clock
      case (writer_state[port])
        WRITER_IDLE: begin
          if (mode != MODE_DRAIN && buf_init_done) begin
            if (mode == MODE_RANDOM && chance(30)) begin
              // gap
            end else begin
              writer_cells[port] = packet_cells();
              writer_done[port] = 0;
              writer_final_beat[port] = mode == MODE_SHORT || mode == MODE_SINGLE ? 0 :
                  $urandom % CELL_BEATS;
              writer_abort[port] = mode == MODE_RANDOM && chance(15);
              writer_packet[port].cells.delete();
              writer_state[port] = WRITER_REQUEST;
            end
          end
        end
        WRITER_HOLD: begin
          if (writer_wait[port] > 0) begin
            writer_wait[port]--;
          end
          if (writer_wait[port] == 0) begin
            writer_state[port] = writer_done[port] == writer_cells[port] ? WRITER_IDLE :
                WRITER_REQUEST;
            if (writer_state[port] == WRITER_REQUEST && mode == MODE_RANDOM && chance(20)) begin
              writer_wait[port]  = 1 + $urandom % 4;
              writer_state[port] = WRITER_HOLD;
            end
          end
        end
        default: ;
      endcase

      ing_buf_wr_valid[port] <= writer_state[port] == WRITER_REQUEST &&
          now + 1 >= writer_bus_free[port];
      ing_buf_wr[port].last_beat <= BEAT_SEL_W'(writer_done[port] == writer_cells[port] - 1 ?
                                                writer_final_beat[port] : CELL_BEATS - 1);
      ing_buf_wr[port].link_valid <= writer_done[port] != 0;
      ing_buf_wr[port].link_ptr <= PTR_W'(writer_prev[port]);
      ing_buf_free_valid[port] <= writer_state[port] == WRITER_REPLAY;
      ing_buf_free_ptr[port] <= writer_packet[port].cells.size() != 0 ?
          PTR_W'(writer_packet[port].cells[0]) : '0;
      slot = int'((now + 1) % longint'(RING));
      ing_buf_wr_data[port] <= data_due[port][slot] ? data_beat[port][slot] : 'x;
      data_due[port][slot] = 1'b0;
    end
  endtask

  // A read granted on the bank in this clock
  function automatic bit read_won(input logic [BANK_W-1:0] bank);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (egr_buf_rd_valid[port] && buf_egr_rd_grant[port] && egr_buf_rd[port].ptr.bank == bank) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Readers
  // A reader takes a whole packet, reads its first cell, then each next cell
  // at the link returned two clocks after the grant.
  task automatic readers_step();
    longint now;
    int slot;
    int flow;
    now = cycle;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int ptr;
      // Data and link checks of this clock
      slot = int'(now % longint'(RING));
      if (buf_egr_rd_data_valid[port] !== expect_due[port][slot]) begin
        fail($sformatf(
             "port %0d data valid %0b, expected %0b",
             port,
             buf_egr_rd_data_valid[port],
             expect_due[port][slot]
             ));
      end else if (expect_due[port][slot] && buf_egr_rd_data[port] !== expect_beat[port][slot]) begin
        fail($sformatf("port %0d read data differs", port));
      end

      expect_due[port][slot] = 1'b0;

      if (egr_buf_rd_valid[port]) begin
        if (buf_egr_rd_grant[port]) begin
          ptr = reader_packet[port].cells[reader_cell[port]];
          read_grants++;
          if (mode == MODE_RATE || mode == MODE_SHORT) rate_read_grants++;
          if (mode == MODE_SINGLE) single_reads++;
          if (!owned[ptr]) begin
            fail($sformatf("port %0d read cell %0d, which is free", port, ptr));
          end
          owned[ptr] = 1'b0;
          for (int beat = 0; beat <= int'(egr_buf_rd[port].last_beat); beat++) begin
            slot = int'((now + longint'(RD_DATA_LAG) + longint'(beat)) % longint'(RING));
            expect_due[port][slot] = 1'b1;
            expect_beat[port][slot] = beat_data(cell_salt[ptr], beat);
          end
          reader_grant_at[port] = now;
          reader_free_at[port]  = now + longint'(egr_buf_rd[port].last_beat) + 1;
          // The last cell's link is not followed, so the next packet can start
          if (reader_cell[port] == reader_packet[port].cells.size() - 1) begin
            packets_read++;
            reader_state[port] = READER_IDLE;
          end else begin
            reader_state[port] = READER_LINK;
          end
        end else if ((mode == MODE_RATE || mode == MODE_SHORT) && now >= reader_free_at[port]) begin
          rate_read_losses++;
        end else if (mode == MODE_SINGLE && !read_won(egr_buf_rd[port].ptr.bank)) begin
          single_read_holds++;
        end
      end

      if (reader_state[port] == READER_LINK && now == reader_grant_at[port] + longint'(LINK_LAG)) begin
        reader_cell[port]++;
        ptr = reader_packet[port].cells[reader_cell[port]];
        if (flat(buf_egr_rd_link[port]) != ptr) begin
          fail($sformatf("port %0d link %0d, expected %0d", port, flat(buf_egr_rd_link[port]), ptr
               ));
        end
        reader_state[port] = READER_REQUEST;
        reader_wait[port]  = mode == MODE_RANDOM && chance(15) ? 1 + $urandom % 6 : 0;
      end

      // Outside random traffic each reader takes one writer's packets in order
      if (reader_state[port] == READER_IDLE && !readers_paused) begin
        flow = (port + 1) % NUM_PORTS;
        if (flow_packets[flow].size() != 0 && flow_packets[flow][0].ready_cycle <= now) begin
          reader_packet[port] = flow_packets[flow].pop_front();
          reader_state[port]  = READER_REQUEST;
        end else if (ready_packets.size() != 0 && ready_packets[0].ready_cycle <= now &&
                     !(mode == MODE_RANDOM && chance(
                20
            ))) begin
          reader_packet[port] = ready_packets.pop_front();
          reader_state[port]  = READER_REQUEST;
        end
        reader_cell[port] = 0;
        reader_wait[port] = 0;
      end

      if (reader_state[port] == READER_REQUEST && reader_wait[port] > 0) begin
        reader_wait[port]--;
      end
      egr_buf_rd_valid[port] <= reader_state[port] == READER_REQUEST && reader_wait[port] == 0;
      if (reader_state[port] == READER_REQUEST) begin
        ptr = reader_packet[port].cells[reader_cell[port]];
        egr_buf_rd[port].ptr <= PTR_W'(ptr);
        egr_buf_rd[port].last_beat <=
            BEAT_SEL_W'(reader_cell[port] == reader_packet[port].cells.size() - 1 ?
                        reader_packet[port].final_beat : CELL_BEATS - 1);
      end
    end
  endtask

  always @(posedge clk) begin
    if (in_reset) begin
      ing_buf_wr_valid   <= '0;
      ing_buf_free_valid <= '0;
      egr_buf_rd_valid   <= '0;
    end else begin
      writers_step();
      readers_step();
      track_spread();
    end
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      for (int port = 0; port < NUM_PORTS; port++) begin
        $display("port %0d: writer state %0d (%0d of %0d cells), reader state %0d", port,
                 writer_state[port], writer_done[port], writer_cells[port], reader_state[port]);
      end
      $display("ready packets %0d, cells in use %0d, flow packets %0d %0d %0d %0d, mode %0d",
               ready_packets.size(), owned_count(), flow_packets[0].size(), flow_packets[1].size(),
               flow_packets[2].size(), flow_packets[3].size(), mode);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic do_reset();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    init_clocks = 0;
    while (!buf_init_done) begin
      @(posedge clk);
      init_clocks++;
      if (init_clocks > INIT_LIMIT) begin
        fail($sformatf("free lists not ready after %0d clocks", init_clocks));
        break;
      end
    end
    $display("init: %0d clocks from reset release to buf_init_done", init_clocks + 1);
    in_reset = 1'b0;
  endtask

  // Bank fill, as the spread of free cells between the fullest and the
  // emptiest bank while the buffer is at most half full
  function automatic void track_spread();
    int low;
    int high;
    int free_cells;
    low = BANK_CELLS;
    high = 0;
    free_cells = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_cells += int'(u_dut.free_count[bank]);
      low  = int'(u_dut.free_count[bank]) < low ? int'(u_dut.free_count[bank]) : low;
      high = int'(u_dut.free_count[bank]) > high ? int'(u_dut.free_count[bank]) : high;
    end
    if (free_cells >= NUM_CELLS / 2 && high - low > max_spread) max_spread = high - low;
  endfunction

  function automatic bit traffic_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (writer_state[port] != WRITER_IDLE || reader_state[port] != READER_IDLE) return 1'b0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (flow_packets[port].size() != 0) return 1'b0;
    end
    return ready_packets.size() == 0;
  endfunction

  task automatic drain();
    int idle;
    mode = MODE_DRAIN;
    idle = 0;
    while (idle < 20) begin
      @(posedge clk);
      idle = traffic_idle() ? idle + 1 : 0;
    end
  endtask

  function automatic int owned_count();
    int count;
    count = 0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      count += int'(owned[index]);
    end
    return count;
  endfunction

  function automatic void check_all_free(input string when);
    int owned_cells;
    int free_cells;
    owned_cells = owned_count();
    free_cells  = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_cells += int'(u_dut.free_count[bank]);
    end
    if (owned_cells != 0 || free_cells != NUM_CELLS) begin
      fail(
          $sformatf(
          "%s: %0d cells in use in the model, %0d free in the buffer", when, owned_cells, free_cells
          ));
    end else begin
      $display("%s: all %0d cells free", when, NUM_CELLS);
    end
  endfunction

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    salt_next = 1;
    mode = MODE_RANDOM;
    rst_n = 1'b0;
    in_reset = 1'b1;

    // Random traffic with gaps, aborts and a reset in the middle
    do_reset();
    repeat (RESET_AT) @(posedge clk);
    $display("reset in mid-traffic at cycle %0d, %0d cells in use", cycle, owned_count());
    do_reset();
    repeat (RANDOM_CYCLES - RESET_AT) @(posedge clk);
    drain();
    check_all_free("random traffic drained");

    // Buffer filled to the last cell with the readers stopped, so that writes
    // wait for free cells, then the readers start again
    readers_paused = 1'b1;
    mode = MODE_RANDOM;
    full_waits = write_waits;
    while (owned_count() < NUM_CELLS) @(posedge clk);
    repeat (50) @(posedge clk);
    full_waits = write_waits - full_waits;
    $display("buffer full at cycle %0d, %0d write waits", cycle, full_waits);
    if (full_waits == 0) fail("writes never waited on a full buffer");
    readers_paused = 1'b0;
    repeat (2000) @(posedge clk);
    drain();
    check_all_free("full buffer drained");

    // Full rate on every port, full cells only between packet ends
    mode = MODE_RATE;
    repeat (RATE_CYCLES) @(posedge clk);
    drain();
    check_all_free("full-rate traffic drained");
    $display(
        "long packets: %0d writes, %0d write waits, %0d reads, %0d clocks lost to bank conflicts",
        rate_write_grants, rate_write_waits, rate_read_grants, rate_read_losses);
    long_losses = rate_read_losses;
    long_reads = rate_read_grants;
    total_waits = rate_write_waits;
    rate_write_grants = 0;
    rate_write_waits = 0;
    rate_read_grants = 0;
    rate_read_losses = 0;

    // Two-cell packets of five beats at full rate, the shortest that still
    // needs line rate
    mode = MODE_SHORT;
    repeat (RATE_CYCLES) @(posedge clk);
    drain();
    check_all_free("short-packet traffic drained");
    $display(
        "short packets: %0d writes, %0d write waits, %0d reads, %0d clocks lost to bank conflicts",
        rate_write_grants, rate_write_waits, rate_read_grants, rate_read_losses);

    // One-beat cells on every port. Each bank is then open in most clocks,
    // and a write must never hold off a read, because no write waits. A
    // writer asks every other clock, so the odd ports start a clock late to
    // keep writes coming in every clock.
    mode = MODE_SINGLE;
    for (int port = 1; port < NUM_PORTS; port += 2) begin
      writer_state[port] = WRITER_HOLD;
      writer_wait[port]  = 1;
    end
    repeat (RATE_CYCLES) @(posedge clk);
    drain();
    check_all_free("one-beat traffic drained");
    $display(
        "one-beat cells: %0d writes, %0d write waits, %0d reads, %0d reads held off with their bank idle",
        single_writes, single_write_waits, single_reads, single_read_holds);
    if (single_write_waits != 0 || single_read_holds != 0) begin
      fail("one-beat cells: a write waited or a read was held off its idle bank");
    end
    if (single_reads < longint'(RATE_CYCLES)) begin
      fail("one-beat cells: fewer than one read per clock");
    end

    $display("write grants %0d, write waits %0d, replays %0d, read grants %0d, packets read %0d",
             write_grants, write_waits, replays, read_grants, packets_read);
    if (rate_write_waits + total_waits != 0) begin
      fail("a write waited at full rate with free cells in the buffer");
    end
    if (long_losses * 100 > long_reads || rate_read_losses * 100 > rate_read_grants) begin
      fail("reads lost more than one clock per hundred reads to bank conflicts");
    end
    $display("largest spread of free cells between banks: %0d of %0d", max_spread, BANK_CELLS);
    if (max_spread > BANK_CELLS / 8) begin
      fail("banks filled unevenly");
    end
    if (read_grants == 0 || replays == 0) begin
      fail("traffic did not reach reads and replays");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
