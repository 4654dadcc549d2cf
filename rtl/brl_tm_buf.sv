// Shared cell buffer. Each of the eight banks has four one-port data lanes, a
// link RAM and a free list, and a cell access sweeps the lanes in consecutive
// clocks, so a bank can start one access every clock. Each clock every read
// gets its bank, each write gets the bank after its port's previous cell or
// else an open bank with many free cells, and replayed pointers go into free
// lists that no read frees into. Link writes wait for their link bank in a
// register per port.
module brl_tm_buf
  import brl_tm_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    buf_init_done,
    input  logic        [NUM_PORTS-1:0]             ing_buf_wr_valid,
    input  cell_write_t [NUM_PORTS-1:0]             ing_buf_wr,
    output logic        [NUM_PORTS-1:0]             buf_ing_wr_grant,
    output cell_ptr_t   [NUM_PORTS-1:0]             buf_ing_wr_ptr,
    input  logic        [NUM_PORTS-1:0][DATA_W-1:0] ing_buf_wr_data,
    input  logic        [NUM_PORTS-1:0]             ing_buf_free_valid,
    input  cell_ptr_t   [NUM_PORTS-1:0]             ing_buf_free_ptr,
    output logic        [NUM_PORTS-1:0]             buf_ing_free_ready,
    input  logic        [NUM_PORTS-1:0]             egr_buf_rd_valid,
    input  cell_read_t  [NUM_PORTS-1:0]             egr_buf_rd,
    output logic        [NUM_PORTS-1:0]             buf_egr_rd_grant,
    output cell_ptr_t   [NUM_PORTS-1:0]             buf_egr_rd_link,
    output logic        [NUM_PORTS-1:0]             buf_egr_rd_data_valid,
    output logic        [NUM_PORTS-1:0][DATA_W-1:0] buf_egr_rd_data
);

  // Link RAMs and free lists become macros above this size, because as flops
  // they would take most of the block's cell budget.
  localparam int FLOP_LIMIT_BITS = 1024;
  localparam int COUNT_W = INDEX_W + 1;
  localparam int READ_AGES = 3;

  // One access of a bank, as it moves from lane to lane
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [PORT_W-1:0]     port;
    logic [BEAT_SEL_W-1:0] last_beat;
    logic [INDEX_W-1:0]    index;
  } lane_op_t;

  // A granted read, seen from its port
  typedef struct packed {
    logic                  valid;
    logic [BANK_W-1:0]     bank;
    logic [BEAT_SEL_W-1:0] last_beat;
  } port_read_t;

  typedef struct packed {
    logic                  active;
    logic [BANK_W-1:0]     bank;
    logic [BEAT_SEL_W-1:0] lane;
    logic [BEAT_SEL_W-1:0] last_beat;
  } port_sweep_t;

  typedef struct packed {
    logic      valid;
    cell_ptr_t target;
    cell_ptr_t next;
  } link_write_t;

  // Free-list init
  logic                                                    init_active_q;
  logic        [  INDEX_W-1:0]                             init_index_q;
  logic                                                    init_done_q;

  // Free lists
  logic        [NUM_BANKS-1:0]                             free_push;
  logic        [NUM_BANKS-1:0][   INDEX_W-1:0]             free_push_index;
  logic        [NUM_BANKS-1:0]                             free_pop;
  logic        [NUM_BANKS-1:0]                             head_valid;
  logic        [NUM_BANKS-1:0][   INDEX_W-1:0]             head_index;
  logic        [NUM_BANKS-1:0][   COUNT_W-1:0]             free_count;
  logic        [NUM_BANKS-1:0]                             release_d;
  logic        [NUM_BANKS-1:0][   INDEX_W-1:0]             release_index_d;
  logic        [NUM_BANKS-1:0]                             release_q;
  logic        [NUM_BANKS-1:0][   INDEX_W-1:0]             release_index_q;
  logic        [   BANK_W-1:0]                             fill_first_q;
  logic        [   BANK_W-1:0]                             fill_scan_q;

  // Bank pipeline
  lane_op_t    [NUM_BANKS-1:0]                             write_op_d;
  lane_op_t    [NUM_BANKS-1:0]                             write_op_q;
  lane_op_t    [NUM_BANKS-1:0]                             read_op_d;
  lane_op_t    [NUM_BANKS-1:0]                             read_op_q;
  lane_op_t    [NUM_BANKS-1:0]                             read_wait_q;
  lane_op_t    [NUM_BANKS-1:0][CELL_BEATS-1:0]             lane_op_q;
  logic        [NUM_BANKS-1:0][    PORT_W-1:0]             bank_write_port;
  logic        [NUM_BANKS-1:0][    DATA_W-1:0]             bank_write_data;
  logic        [NUM_BANKS-1:0][CELL_BEATS-1:0][DATA_W-1:0] lane_read_data;

  // Read matching
  logic        [   PORT_W-1:0]                             port_turn_q;
  logic        [NUM_PORTS-1:0]                             read_request;
  logic        [NUM_PORTS-1:0]                             read_beaten;
  logic        [NUM_PORTS-1:0]                             read_grant;
  logic        [NUM_PORTS-1:0]                             read_retry_q;
  logic        [NUM_PORTS-1:0][BEAT_SEL_W-1:0]             read_hold_q;
  logic        [NUM_BANKS-1:0]                             read_reserved;
  logic        [NUM_BANKS-1:0]                             read_frees;

  // Write matching
  logic        [NUM_BANKS-1:0]                             write_busy;
  logic        [NUM_BANKS-1:0]                             write_open;
  logic        [NUM_BANKS-1:0][    BANK_W-1:0]             open_rank;
  logic        [     BANK_W:0]                             open_count;
  logic        [NUM_PORTS-1:0]                             write_request;
  logic        [NUM_PORTS-1:0][    BANK_W-1:0]             follow_bank;
  logic        [NUM_PORTS-1:0][    BANK_W-1:0]             last_bank_q;
  logic        [NUM_PORTS-1:0]                             follow_want;
  logic        [NUM_PORTS-1:0]                             follow_grant;
  logic        [NUM_BANKS-1:0]                             follow_taken;
  logic        [NUM_BANKS-1:0]                             rank_open;
  logic        [     BANK_W:0]                             rank_count;
  logic        [NUM_PORTS-1:0]                             rank_request;
  logic        [NUM_PORTS-1:0][    PORT_W-1:0]             request_rank;
  logic        [     PORT_W:0]                             request_count;
  logic                                                    write_short;
  logic        [NUM_PORTS-1:0]                             write_grant;
  logic        [NUM_PORTS-1:0][    BANK_W-1:0]             write_bank;
  logic        [NUM_PORTS-1:0]                             write_waited_q;

  // Replays
  logic        [NUM_PORTS-1:0]                             replay_request;
  logic        [NUM_PORTS-1:0]                             replay_ready;

  // Links
  link_write_t [NUM_PORTS-1:0]                             link_pending_d;
  link_write_t [NUM_PORTS-1:0]                             link_pending_q;
  logic        [NUM_PORTS-1:0]                             link_written;
  logic        [NUM_BANKS-1:0]                             link_write_en;
  logic        [NUM_BANKS-1:0][   INDEX_W-1:0]             link_write_index;
  cell_ptr_t   [NUM_BANKS-1:0]                             link_write_next;
  cell_ptr_t   [NUM_BANKS-1:0]                             link_read_data;

  // Read return
  port_read_t  [NUM_PORTS-1:0][ READ_AGES-1:0]             read_age_q;
  port_sweep_t [NUM_PORTS-1:0]                             port_sweep_q;
  logic        [NUM_PORTS-1:0]                             read_data_valid_q;
  logic        [NUM_PORTS-1:0][    DATA_W-1:0]             read_data_q;

  function automatic logic [PORT_W-1:0] port_position(input logic [PORT_W-1:0] port,
                                                      input logic [PORT_W-1:0] turn);
    return port - turn;
  endfunction

  // Init
  // Every bank's free list takes one index per clock, all banks at once, and
  // the block is ready once every prefetch holds a head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
      init_done_q   <= 1'b0;
    end else begin
      if (init_active_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == INDEX_W'(BANK_CELLS - 1)) begin
          init_active_q <= 1'b0;
        end
      end
      if (!init_active_q && &head_valid) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign buf_init_done = init_done_q;

  // Read matching
  // A read that lost its bank last clock goes ahead of new ones. A port's
  // next read is held off until its previous read's beats have left.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_request[port] = init_done_q && egr_buf_rd_valid[port] && read_hold_q[port] == '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_beaten[port] = 1'b0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (other != port && read_request[other] &&
            egr_buf_rd[other].ptr.bank == egr_buf_rd[port].ptr.bank &&
            ((read_retry_q[other] && !read_retry_q[port]) ||
             (read_retry_q[other] == read_retry_q[port] &&
              port_position(
                PORT_W'(other), port_turn_q
            ) < port_position(
                PORT_W'(port), port_turn_q
            )))) begin
          read_beaten[port] = 1'b1;
        end
      end
      read_grant[port] = read_request[port] && !read_beaten[port] &&
          !read_reserved[egr_buf_rd[port].ptr.bank];
    end
  end

  assign buf_egr_rd_grant = read_grant;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      read_frees[bank] = 1'b0;
      read_op_d[bank]  = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (read_grant[port] && egr_buf_rd[port].ptr.bank == BANK_W'(bank)) begin
          read_frees[bank]          = 1'b1;
          read_op_d[bank].valid     = 1'b1;
          read_op_d[bank].port      = PORT_W'(port);
          read_op_d[bank].last_beat = egr_buf_rd[port].last_beat;
          read_op_d[bank].index     = egr_buf_rd[port].ptr.index;
        end
      end
    end
  end

  // Open banks
  // A write starts on lane 0 two clocks after its grant and a read three, so
  // a write avoids the banks read last clock. A bank writes one lane at a
  // time, which lets all of its lanes share one write bus.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_busy[bank] = (write_op_q[bank].valid && write_op_q[bank].last_beat != '0) ||
          (lane_op_q[bank][0].valid && lane_op_q[bank][0].write &&
           lane_op_q[bank][0].last_beat >= BEAT_SEL_W'(2)) ||
          (lane_op_q[bank][1].valid && lane_op_q[bank][1].write &&
           lane_op_q[bank][1].last_beat == BEAT_SEL_W'(3));
      write_open[bank] = init_done_q && head_valid[bank] && !read_op_q[bank].valid &&
          !write_busy[bank];
    end
  end

  // Bank after the port's previous cell
  // A cell goes to the bank after the last cell that its port wrote, across
  // packets too, when that bank is open. A transmitter then reads its flow's
  // cells in bank order, so two transmitters in step meet at most once.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_request[port] = init_done_q && ing_buf_wr_valid[port];
      follow_bank[port]   = last_bank_q[port] + 1'b1;
      follow_want[port]   = write_request[port] && write_open[follow_bank[port]];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      follow_grant[port] = follow_want[port];
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (other != port && follow_want[other] && follow_bank[other] == follow_bank[port] &&
            port_position(
                PORT_W'(other), port_turn_q
            ) < port_position(
                PORT_W'(port), port_turn_q
            )) begin
          follow_grant[port] = 1'b0;
        end
      end
    end
    follow_taken = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (follow_grant[port]) begin
        follow_taken[follow_bank[port]] = 1'b1;
      end
    end
  end

  // Bank and port ranks
  // The other writes take the remaining open banks in rank order from the
  // bank with the most free cells, ports with a waiting write first. The
  // port of rank r takes the bank of rank r.
  assign rank_open = write_open & ~follow_taken;

  always_comb begin
    open_count = '0;
    rank_count = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      open_count = open_count + (BANK_W + 1)'(write_open[bank]);
      rank_count = rank_count + (BANK_W + 1)'(rank_open[bank]);
      open_rank[bank] = '0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (rank_open[other] &&
            BANK_W'(BANK_W'(other) - fill_first_q) < BANK_W'(BANK_W'(bank) - fill_first_q)) begin
          open_rank[bank] = open_rank[bank] + 1'b1;
        end
      end
    end
    request_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_count = request_count + (PORT_W + 1)'(write_request[port]);
      rank_request[port] = write_request[port] && !follow_grant[port];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_rank[port] = '0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (other != port && rank_request[other] &&
            ((write_waited_q[other] && !write_waited_q[port]) ||
             (write_waited_q[other] == write_waited_q[port] &&
              port_position(
                PORT_W'(other), port_turn_q
            ) < port_position(
                PORT_W'(port), port_turn_q
            )))) begin
          request_rank[port] = request_rank[port] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_grant[port] = follow_grant[port] ||
          (rank_request[port] && (BANK_W + 1)'(request_rank[port]) < rank_count);
      write_bank[port] = follow_bank[port];
      if (!follow_grant[port]) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (rank_open[bank] && open_rank[bank] == BANK_W'(request_rank[port])) begin
            write_bank[port] = BANK_W'(bank);
          end
        end
      end
      buf_ing_wr_ptr[port].bank  = write_bank[port];
      buf_ing_wr_ptr[port].index = head_index[write_bank[port]];
    end
  end

  assign buf_ing_wr_grant = write_grant;

  // Write priority over reads
  // A write that finds no open bank waits, and in this clock we keep reads
  // off every bank with a free index, so that it finds one in the next clock.
  // The compare is made at the width of open_count, because all eight banks
  // open do not fit in the width of the port count.
  assign write_short = (BANK_W + 1)'(request_count) > open_count;
  assign read_reserved = write_short ? head_valid : '0;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_pop[bank]   = 1'b0;
      write_op_d[bank] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (write_grant[port] && write_bank[port] == BANK_W'(bank)) begin
          free_pop[bank]             = 1'b1;
          write_op_d[bank].valid     = 1'b1;
          write_op_d[bank].write     = 1'b1;
          write_op_d[bank].port      = PORT_W'(port);
          write_op_d[bank].last_beat = ing_buf_wr[port].last_beat;
          write_op_d[bank].index     = head_index[bank];
        end
      end
    end
  end

  // Replays
  // A replayed pointer goes into a free list that no read frees into in this
  // clock, one per bank, the first port in turn order first.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      replay_request[port] = init_done_q && ing_buf_free_valid[port] &&
          !read_frees[ing_buf_free_ptr[port].bank];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      replay_ready[port] = replay_request[port];
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (other != port && replay_request[other] &&
            ing_buf_free_ptr[other].bank == ing_buf_free_ptr[port].bank &&
            port_position(
                PORT_W'(other), port_turn_q
            ) < port_position(
                PORT_W'(port), port_turn_q
            )) begin
          replay_ready[port] = 1'b0;
        end
      end
    end
  end

  assign buf_ing_free_ready = replay_ready;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      release_d[bank]       = read_frees[bank];
      release_index_d[bank] = read_op_d[bank].index;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (replay_ready[port] && ing_buf_free_ptr[port].bank == BANK_W'(bank)) begin
          release_d[bank]       = 1'b1;
          release_index_d[bank] = ing_buf_free_ptr[port].index;
        end
      end
    end
  end

  // Matching state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_turn_q    <= '0;
      read_retry_q   <= '0;
      read_hold_q    <= '0;
      write_waited_q <= '0;
      last_bank_q    <= '0;
      release_q      <= '0;
      fill_first_q   <= '0;
      fill_scan_q    <= '0;
    end else begin
      port_turn_q    <= port_turn_q + 1'b1;
      read_retry_q   <= read_request & ~read_grant;
      write_waited_q <= write_request & ~write_grant;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (write_grant[port]) begin
          last_bank_q[port] <= write_bank[port];
        end
      end
      release_q <= release_d;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (read_grant[port]) begin
          read_hold_q[port] <= egr_buf_rd[port].last_beat;
        end else if (read_hold_q[port] != '0) begin
          read_hold_q[port] <= read_hold_q[port] - 1'b1;
        end
      end
      fill_scan_q <= fill_scan_q + 1'b1;
      if (free_count[fill_scan_q] > free_count[fill_first_q]) begin
        fill_first_q <= fill_scan_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (release_d[bank]) begin
        release_index_q[bank] <= release_index_d[bank];
      end
    end
  end

  // Free lists
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_free
    assign free_push[bank]       = init_active_q || release_q[bank];
    assign free_push_index[bank] = init_active_q ? init_index_q : release_index_q[bank];

    brl_tm_free_list #(
        .FLOP_LIMIT_BITS(FLOP_LIMIT_BITS)
    ) u_free_list (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (free_push[bank]),
        .push_index(free_push_index[bank]),
        .pop       (free_pop[bank]),
        .head_valid(head_valid[bank]),
        .head_index(head_index[bank]),
        .free_count(free_count[bank])
    );
  end

  // Bank pipeline
  // Grants enter lane 0 two clocks (writes) or three clocks (reads) later
  // and move one lane per clock up to their last beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_op_q  <= '0;
      read_op_q   <= '0;
      read_wait_q <= '0;
      lane_op_q   <= '0;
    end else begin
      write_op_q  <= write_op_d;
      read_op_q   <= read_op_d;
      read_wait_q <= read_op_q;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        lane_op_q[bank][0] <= write_op_q[bank].valid ? write_op_q[bank] : read_wait_q[bank];
        for (int lane = 1; lane < CELL_BEATS; lane++) begin
          if (lane_op_q[bank][lane-1].valid &&
              lane_op_q[bank][lane-1].last_beat >= BEAT_SEL_W'(lane)) begin
            lane_op_q[bank][lane] <= lane_op_q[bank][lane-1];
          end else begin
            lane_op_q[bank][lane] <= '0;
          end
        end
      end
    end
  end

  // Data lanes
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_comb begin
      bank_write_port[bank] = '0;
      for (int lane = 0; lane < CELL_BEATS; lane++) begin
        if (lane_op_q[bank][lane].valid && lane_op_q[bank][lane].write) begin
          bank_write_port[bank] = lane_op_q[bank][lane].port;
        end
      end
    end

    assign bank_write_data[bank] = ing_buf_wr_data[bank_write_port[bank]];

    for (genvar lane = 0; lane < CELL_BEATS; lane++) begin : g_lane
      brl_ram_1rw #(
          .DEPTH(BANK_CELLS),
          .WIDTH(DATA_W)
      ) u_lane (
          .clk  (clk),
          .en   (lane_op_q[bank][lane].valid),
          .we   (lane_op_q[bank][lane].write),
          .addr (lane_op_q[bank][lane].index),
          .wdata(bank_write_data[bank]),
          .rdata(lane_read_data[bank][lane])
      );
    end

    brl_ram_1r1w #(
        .DEPTH          (BANK_CELLS),
        .WIDTH          (PTR_W),
        .FLOP_LIMIT_BITS(FLOP_LIMIT_BITS)
    ) u_link (
        .clk       (clk),
        .read_en   (read_op_q[bank].valid),
        .read_addr (read_op_q[bank].index),
        .read_data (link_read_data[bank]),
        .write_en  (link_write_en[bank]),
        .write_addr(link_write_index[bank]),
        .write_data(link_write_next[bank])
    );
  end

  // Link writes
  // A port writes a link at most once per four clocks, because only a full
  // cell has a successor, so one register per port is enough. Each link bank
  // takes one a clock, which bounds the wait at three clocks.
  always_comb begin
    link_written = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      link_write_en[bank]    = 1'b0;
      link_write_index[bank] = '0;
      link_write_next[bank]  = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!link_write_en[bank] && link_pending_q[port].valid &&
            link_pending_q[port].target.bank == BANK_W'(bank)) begin
          link_write_en[bank]    = 1'b1;
          link_write_index[bank] = link_pending_q[port].target.index;
          link_write_next[bank]  = link_pending_q[port].next;
          link_written[port]     = 1'b1;
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (write_grant[port] && ing_buf_wr[port].link_valid) begin
        link_pending_d[port].valid      = 1'b1;
        link_pending_d[port].target     = ing_buf_wr[port].link_ptr;
        link_pending_d[port].next.bank  = write_bank[port];
        link_pending_d[port].next.index = head_index[write_bank[port]];
      end else if (link_written[port]) begin
        link_pending_d[port] = '0;
      end else begin
        link_pending_d[port] = link_pending_q[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pending_q <= '0;
    end else begin
      link_pending_q <= link_pending_d;
    end
  end

  // Read return
  // The link comes from the link RAM two clocks after the grant. Beat k
  // leaves lane k of the bank in clock t + 4 + k and is registered out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_age_q        <= '0;
      port_sweep_q      <= '0;
      read_data_valid_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        read_age_q[port][0].valid     <= read_grant[port];
        read_age_q[port][0].bank      <= egr_buf_rd[port].ptr.bank;
        read_age_q[port][0].last_beat <= egr_buf_rd[port].last_beat;
        for (int age = 1; age < READ_AGES; age++) begin
          read_age_q[port][age] <= read_age_q[port][age-1];
        end
        if (read_age_q[port][READ_AGES-1].valid) begin
          port_sweep_q[port].active    <= 1'b1;
          port_sweep_q[port].bank      <= read_age_q[port][READ_AGES-1].bank;
          port_sweep_q[port].lane      <= '0;
          port_sweep_q[port].last_beat <= read_age_q[port][READ_AGES-1].last_beat;
        end else if (port_sweep_q[port].active &&
                     port_sweep_q[port].lane != port_sweep_q[port].last_beat) begin
          port_sweep_q[port].lane <= port_sweep_q[port].lane + 1'b1;
        end else begin
          port_sweep_q[port].active <= 1'b0;
        end
        read_data_valid_q[port] <= port_sweep_q[port].active;
      end
    end
  end

  // The data register has no enable, because its value matters only while
  // the valid beside it is high.
  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_data_q[port] <= lane_read_data[port_sweep_q[port].bank][port_sweep_q[port].lane];
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      buf_egr_rd_link[port] = link_read_data[read_age_q[port][1].bank];
    end
  end

  assign buf_egr_rd_data_valid = read_data_valid_q;
  assign buf_egr_rd_data       = read_data_q;

endmodule
