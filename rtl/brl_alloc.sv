// Array allocator of the node banks and the result bank. Every bank is cut
// into pages of 32 granules, and a page with free room sits on the list of the
// longest free run in its free map. An allocation takes the head page of the
// smallest class that fits, and a release sets its bits in the map, which
// merges free neighbours by construction. Freed arrays wait out a full lookup
// latency in a quarantine FIFO before they reach a map.
module brl_alloc
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       lpmupd_alloc_req_valid,
    input  alloc_req_t lpmupd_alloc_req,
    output logic       alloc_lpmupd_req_ready,
    output logic       alloc_lpmupd_rsp_valid,
    output alloc_rsp_t alloc_lpmupd_rsp,

    input  logic        lpmupd_alloc_free_valid,
    input  alloc_free_t lpmupd_alloc_free,
    output logic        alloc_lpmupd_free_ready,

    output alloc_free_words_t alloc_cmd_free_words,
    output alloc_class_t      alloc_cmd_largest_class,
    output logic              alloc_busy
);

  localparam int OFFSET_W = $clog2(PAGE_GRANULES);
  localparam int LOCAL_PAGE_W = ALLOC_PTR_W - OFFSET_W;
  localparam int FRESH_W = LOCAL_PAGE_W + 1;
  localparam int HEAD_DEPTH = ALLOC_BANKS * PAGE_GRANULES;
  localparam int HEAD_AW = $clog2(HEAD_DEPTH);

  // A delete that collapses a long path frees more arrays than this at once,
  // and the extra frees simply wait on free ready.
  localparam int QUARANTINE_DEPTH = 8;

  // Bank geometry
  typedef int bank_table_t[ALLOC_BANKS];

  function automatic int bank_granules(input int bank);
    return bank == RES_BANK ? RES_WORDS * RES_LANES : LEVEL_DEPTH[bank%NUM_LEVELS];
  endfunction

  function automatic bank_table_t bank_first_pages();
    bank_table_t first;
    int pages;
    pages = 0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      first[b] = pages;
      pages += bank_granules(b) / PAGE_GRANULES;
    end
    return first;
  endfunction

  localparam bank_table_t BANK_FIRST_PAGE = bank_first_pages();
  localparam int LAST_BANK_PAGES = bank_granules(ALLOC_BANKS - 1) / PAGE_GRANULES;
  localparam int TOTAL_PAGES = BANK_FIRST_PAGE[ALLOC_BANKS-1] + LAST_BANK_PAGES;
  localparam int PAGE_W = $clog2(TOTAL_PAGES);

  // Reserve pages at each bank start
  localparam int NODE_RESERVE = MAX_CHILD_ARRAY * (MAX_CHILD_ARRAY - 1) / 2;
  localparam int RES_RESERVE = MAX_RES_ARRAY * (MAX_RES_ARRAY - 1) / 2;
  localparam int NODE_RESERVE_PAGES = (NODE_RESERVE + PAGE_GRANULES - 1) / PAGE_GRANULES;
  localparam int RES_RESERVE_PAGES = (RES_RESERVE + PAGE_GRANULES - 1) / PAGE_GRANULES;

  typedef struct packed {
    logic              valid;
    logic [PAGE_W-1:0] page;
  } link_t;

  typedef struct packed {
    logic [OFFSET_W-1:0]      longest_position;
    logic [PAGE_GRANULES-1:0] free_map;
  } page_map_t;

  typedef enum logic [4:0] {
    ST_INIT,
    ST_IDLE,
    ST_SELECT,
    ST_RESERVE_READ,
    ST_RESERVE_TAKE,
    ST_WAIT,
    ST_REFILL_READ,
    ST_REFILL,
    ST_HEAD_READ,
    ST_PAGE_READ,
    ST_PAGE_DATA,
    ST_MASK,
    ST_RUN_OLD,
    ST_RUN_NEW,
    ST_UNLINK,
    ST_LINK_READ,
    ST_LINK_WRITE,
    ST_LINK_BACK
  } state_e;

  state_e                          state_q;
  state_e                          state_d;

  // Operation under work
  alloc_req_t                      req_q;
  logic                            req_pending_q;
  logic                            fallback_q;
  logic                            release_q;
  logic        [ ALLOC_BANK_W-1:0] release_bank_q;
  logic        [  ALLOC_PTR_W-1:0] release_ptr_q;
  logic        [ ALLOC_SIZE_W-1:0] release_size_q;
  logic        [ ALLOC_BANK_W-1:0] bank;
  logic        [ ALLOC_SIZE_W-1:0] size;
  logic                            req_accept;
  logic                            release_start;

  // Page under work
  logic        [       PAGE_W-1:0] page_q;
  logic        [     OFFSET_W-1:0] position_q;
  logic        [PAGE_GRANULES-1:0] map_q;
  link_t                           previous_q;
  link_t                           next_q;
  logic        [       PAGE_W-1:0] head_page_q;
  logic        [      CLASS_W-1:0] class_old_q;
  logic        [     OFFSET_W-1:0] new_index_q;
  logic        [      CLASS_W-1:0] run_longest;
  logic        [     OFFSET_W-1:0] run_position;
  logic        [PAGE_GRANULES-1:0] span_mask;
  logic                            moving;

  // Bank state
  logic        [PAGE_GRANULES-1:0] class_nonempty;
  logic        [      FRESH_W-1:0] fresh;
  logic                            fresh_left;
  logic        [       PAGE_W-1:0] first_page;
  logic                            class_set;
  logic                            class_clear;
  logic        [     OFFSET_W-1:0] class_index;
  logic                            fresh_take;
  logic        [PAGE_GRANULES-1:0] fit;
  logic                            fit_found;
  logic        [     OFFSET_W-1:0] fit_index;
  logic                            reserve_try;

  // Initialization pass
  logic        [ ALLOC_BANK_W-1:0] init_bank_q;
  logic        [     OFFSET_W-1:0] init_index_q;
  logic                            init_map_write;
  logic        [     OFFSET_W-1:0] init_longest_position;
  logic        [PAGE_GRANULES-1:0] init_free_map;
  logic                            init_link;
  logic        [     OFFSET_W-1:0] init_class;

  // RAM ports
  logic                            map_en;
  logic                            map_we;
  logic        [       PAGE_W-1:0] map_addr;
  page_map_t                       map_wdata;
  page_map_t                       map_rdata;
  logic                            next_en;
  logic                            next_we;
  logic        [       PAGE_W-1:0] next_addr;
  link_t                           next_wdata;
  link_t                           next_rdata;
  logic                            previous_en;
  logic                            previous_we;
  logic        [       PAGE_W-1:0] previous_addr;
  link_t                           previous_wdata;
  link_t                           previous_rdata;
  logic                            head_en;
  logic                            head_we;
  logic        [      HEAD_AW-1:0] head_addr;
  logic        [       PAGE_W-1:0] head_wdata;
  logic        [       PAGE_W-1:0] head_rdata;
  logic                            reserve_valid;
  logic        [  ALLOC_PTR_W-1:0] reserve_ptr;

  // Allocator response
  logic                            respond;
  alloc_rsp_t                      response;
  logic                            response_valid_q;
  alloc_rsp_t                      response_q;

  // Quarantine FIFO
  logic                            free_accept;
  // verilator lint_off UNUSEDSIGNAL
  // The quarantine flag of the head is spent inside the quarantine.
  alloc_free_t                     head_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                            fifo_empty;
  logic                            fifo_full;
  logic                            head_ripe;

  function automatic logic [HEAD_AW-1:0] class_addr(input logic [ALLOC_BANK_W-1:0] bank_index,
                                                    input logic [OFFSET_W-1:0] index);
    return HEAD_AW'(bank_index) * HEAD_AW'(PAGE_GRANULES) + HEAD_AW'(index);
  endfunction

  // Granules below a bound
  function automatic logic [PAGE_GRANULES-1:0] below(input logic [OFFSET_W:0] bound);
    logic [PAGE_GRANULES-1:0] bits;
    for (int i = 0; i < PAGE_GRANULES; i++) begin
      bits[i] = (OFFSET_W + 1)'(i) < bound;
    end
    return bits;
  endfunction

  // Quarantine FIFO
  assign free_accept = lpmupd_alloc_free_valid && alloc_lpmupd_free_ready;

  // We drop free ready while a response updates a free count, to keep the
  // free counts at one change per clock.
  assign alloc_lpmupd_free_ready = !fifo_full && state_q != ST_INIT && !response_valid_q;

  brl_alloc_quarantine #(
      .DEPTH(QUARANTINE_DEPTH)
  ) u_quarantine (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_accept),
      .push_free(lpmupd_alloc_free),
      .pop      (release_start),
      .head_free(head_entry),
      .head_ripe(head_ripe),
      .empty    (fifo_empty),
      .full     (fifo_full)
  );

  // Current bank and size
  always_comb begin
    if (state_q == ST_INIT) begin
      bank = init_bank_q;
    end else if (release_q) begin
      bank = release_bank_q;
    end else begin
      bank = req_q.bank;
    end
    size = release_q ? release_size_q : req_q.size;
  end

  // First page of the bank
  always_comb begin
    first_page = '0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (int'(bank) == b) begin
        first_page = PAGE_W'(BANK_FIRST_PAGE[b]);
      end
    end
  end

  // Smallest fitting class
  always_comb begin
    for (int i = 0; i < PAGE_GRANULES; i++) begin
      fit[i] = class_nonempty[i] && (ALLOC_SIZE_W + 1)'(i) >= (ALLOC_SIZE_W + 1)'(size) - 1'b1;
    end
    fit_found = |fit;
    fit_index = '0;
    for (int i = PAGE_GRANULES - 1; i >= 0; i--) begin
      if (fit[i]) begin
        fit_index = OFFSET_W'(i);
      end
    end
  end

  // Deletes try the reserve first
  assign reserve_try = req_q.for_delete && !fallback_q
      && int'(req_q.size) < (bank == ALLOC_BANK_W'(RES_BANK) ? MAX_RES_ARRAY : MAX_CHILD_ARRAY);

  // Longest free run, two clocks after the map
  brl_alloc_run u_run (
      .clk               (clk),
      .free_map          (map_q),
      .longest_q         (run_longest),
      .longest_position_q(run_position)
  );

  // Granules of the array
  assign span_mask = below(
      (OFFSET_W + 1)'(position_q) + (OFFSET_W + 1)'(size)
  ) & ~below(
      (OFFSET_W + 1)'(position_q)
  );
  assign moving = run_longest != class_old_q;

  // Allocation sequencer
  assign alloc_lpmupd_req_ready = state_q == ST_IDLE;
  assign req_accept = lpmupd_alloc_req_valid && state_q == ST_IDLE;
  assign alloc_busy = req_pending_q || !fifo_empty || (state_q != ST_IDLE && state_q != ST_INIT);

  always_comb begin
    state_d        = state_q;
    release_start  = 1'b0;
    respond        = 1'b0;
    response       = '0;
    fresh_take     = 1'b0;
    class_set      = 1'b0;
    class_clear    = 1'b0;
    class_index    = '0;

    map_en         = 1'b0;
    map_we         = 1'b0;
    map_addr       = page_q;
    map_wdata      = '{longest_position: run_position, free_map: map_q};
    next_en        = 1'b0;
    next_we        = 1'b0;
    next_addr      = page_q;
    next_wdata     = next_q;
    previous_en    = 1'b0;
    previous_we    = 1'b0;
    previous_addr  = page_q;
    previous_wdata = previous_q;
    head_en        = 1'b0;
    head_we        = 1'b0;
    head_addr      = class_addr(bank, class_old_q[OFFSET_W-1:0] - 1'b1);
    head_wdata     = next_q.page;

    unique case (state_q)
      ST_INIT: begin
        map_addr = first_page + PAGE_W'(init_index_q);
        map_en = init_map_write;
        map_we = 1'b1;
        map_wdata.longest_position = init_longest_position;
        map_wdata.free_map = init_free_map;

        // Short last page onto its list
        if (init_link) begin
          class_set      = 1'b1;
          class_index    = init_class;
          head_en        = 1'b1;
          head_we        = 1'b1;
          head_addr      = class_addr(bank, class_index);
          head_wdata     = map_addr;
          next_en        = 1'b1;
          next_we        = 1'b1;
          next_addr      = map_addr;
          next_wdata     = '0;
          previous_en    = 1'b1;
          previous_we    = 1'b1;
          previous_addr  = map_addr;
          previous_wdata = '0;
        end

        if (int'(init_bank_q) == ALLOC_BANKS - 1 && init_index_q == '1) begin
          state_d = ST_IDLE;
        end
      end

      ST_IDLE: begin
        if (req_accept) begin
          state_d = ST_SELECT;
        end else if (head_ripe) begin
          release_start = 1'b1;
          state_d = head_entry.refill && head_entry.size > ALLOC_SIZE_W'(1) ? ST_REFILL_READ
                                                                             : ST_PAGE_READ;
        end
      end

      ST_SELECT: begin
        if (reserve_try) begin
          state_d = ST_RESERVE_READ;
        end else if (fit_found) begin
          state_d = ST_HEAD_READ;
        end else if (fresh_left) begin
          fresh_take = 1'b1;
          state_d = ST_MASK;
        end else if (!fifo_empty) begin
          state_d = ST_WAIT;
        end else begin
          respond = 1'b1;
          state_d = ST_IDLE;
        end
      end

      ST_RESERVE_READ: begin
        state_d = ST_RESERVE_TAKE;
      end

      ST_RESERVE_TAKE: begin
        if (reserve_valid) begin
          respond  = 1'b1;
          response = '{ok: 1'b1, ptr: reserve_ptr};
          state_d  = ST_IDLE;
        end else begin
          state_d = fifo_empty ? ST_SELECT : ST_WAIT;
        end
      end

      // Release ripe heads while waiting
      ST_WAIT: begin
        if (head_ripe) begin
          release_start = 1'b1;
          state_d = head_entry.refill && head_entry.size > ALLOC_SIZE_W'(1) ? ST_REFILL_READ
                                                                             : ST_PAGE_READ;
        end else if (fifo_empty) begin
          state_d = ST_SELECT;
        end
      end

      // A delete shrinks its array by one granule, so the refill takes back
      // the size below the freed array from its front.
      ST_REFILL_READ: begin
        state_d = ST_REFILL;
      end

      ST_REFILL: begin
        state_d = ST_PAGE_READ;
      end

      ST_HEAD_READ: begin
        head_en   = 1'b1;
        head_addr = class_addr(bank, fit_index);
        state_d   = ST_PAGE_READ;
      end

      ST_PAGE_READ: begin
        map_addr = release_q ? first_page + PAGE_W'(release_ptr_q[ALLOC_PTR_W-1:OFFSET_W]) : head_rdata;
        map_en = 1'b1;
        next_addr = map_addr;
        next_en = 1'b1;
        previous_addr = map_addr;
        previous_en = 1'b1;
        state_d = ST_PAGE_DATA;
      end

      ST_PAGE_DATA: begin
        state_d = ST_MASK;
      end

      ST_MASK: begin
        if (!release_q) begin
          respond = 1'b1;
          response.ok = 1'b1;
          response.ptr = {LOCAL_PAGE_W'(page_q - first_page), position_q};
        end
        state_d = ST_RUN_OLD;
      end

      ST_RUN_OLD: begin
        state_d = ST_RUN_NEW;
      end

      ST_RUN_NEW: begin
        state_d = ST_UNLINK;
      end

      ST_UNLINK: begin
        map_en = 1'b1;
        map_we = 1'b1;
        if (moving && class_old_q != '0) begin
          if (previous_q.valid) begin
            next_en   = 1'b1;
            next_we   = 1'b1;
            next_addr = previous_q.page;
          end else begin
            head_en     = 1'b1;
            head_we     = 1'b1;
            class_clear = !next_q.valid;
            class_index = class_old_q[OFFSET_W-1:0] - 1'b1;
          end
          previous_en   = next_q.valid;
          previous_we   = 1'b1;
          previous_addr = next_q.page;
        end
        if (moving && run_longest != '0) begin
          state_d = ST_LINK_READ;
        end else begin
          state_d = req_pending_q ? ST_SELECT : ST_IDLE;
        end
      end

      ST_LINK_READ: begin
        head_en   = 1'b1;
        head_addr = class_addr(bank, new_index_q);
        state_d   = ST_LINK_WRITE;
      end

      ST_LINK_WRITE: begin
        class_set      = 1'b1;
        class_index    = new_index_q;
        head_en        = 1'b1;
        head_we        = 1'b1;
        head_addr      = class_addr(bank, class_index);
        head_wdata     = page_q;
        next_en        = 1'b1;
        next_we        = 1'b1;
        next_wdata     = '{valid: class_nonempty[class_index], page: head_rdata};
        previous_en    = 1'b1;
        previous_we    = 1'b1;
        previous_wdata = '0;
        if (class_nonempty[class_index]) begin
          state_d = ST_LINK_BACK;
        end else begin
          state_d = req_pending_q ? ST_SELECT : ST_IDLE;
        end
      end

      ST_LINK_BACK: begin
        previous_en    = 1'b1;
        previous_we    = 1'b1;
        previous_addr  = head_page_q;
        previous_wdata = '{valid: 1'b1, page: page_q};
        state_d        = req_pending_q ? ST_SELECT : ST_IDLE;
      end

      default: state_d = ST_IDLE;
    endcase
  end

  // Sequencer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
    end else begin
      state_q <= state_d;
    end
  end

  // Operation registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q          <= '0;
      req_pending_q  <= 1'b0;
      fallback_q     <= 1'b0;
      release_q      <= 1'b0;
      release_bank_q <= '0;
      release_ptr_q  <= '0;
      release_size_q <= '0;
    end else begin
      if (req_accept) begin
        req_q <= lpmupd_alloc_req;
      end
      if (req_accept) begin
        req_pending_q <= 1'b1;
      end else if (respond) begin
        req_pending_q <= 1'b0;
      end
      if (req_accept) begin
        fallback_q <= 1'b0;
      end else if (state_q == ST_RESERVE_TAKE && !reserve_valid && fifo_empty) begin
        fallback_q <= 1'b1;
      end
      if (release_start) begin
        release_q <= 1'b1;
      end else if (req_accept || state_d == ST_SELECT) begin
        release_q <= 1'b0;
      end
      if (release_start) begin
        release_bank_q <= head_entry.bank;
        release_ptr_q  <= head_entry.ptr;
        release_size_q <= head_entry.size;
      end else if (state_q == ST_REFILL && !reserve_valid) begin
        release_ptr_q  <= release_ptr_q + ALLOC_PTR_W'(release_size_q) - 1'b1;
        release_size_q <= ALLOC_SIZE_W'(1);
      end
    end
  end

  // Page registers
  always_ff @(posedge clk) begin
    if (state_q == ST_SELECT) begin
      class_old_q <= fresh_take ? '0 : CLASS_W'(fit_index) + 1'b1;
      page_q      <= first_page + PAGE_W'(fresh);
      map_q       <= '1;
      position_q  <= '0;
    end
    if (state_q == ST_PAGE_READ) begin
      page_q     <= map_addr;
      position_q <= release_ptr_q[OFFSET_W-1:0];
    end
    if (state_q == ST_PAGE_DATA) begin
      map_q      <= map_rdata.free_map;
      previous_q <= previous_rdata;
      next_q     <= next_rdata;
      if (!release_q) begin
        position_q <= map_rdata.longest_position;
      end
    end
    if (state_q == ST_MASK) begin
      map_q <= release_q ? map_q | span_mask : map_q & ~span_mask;
    end
    if (state_q == ST_RUN_NEW && release_q) begin
      class_old_q <= run_longest;
    end
    if (state_q == ST_UNLINK) begin
      new_index_q <= OFFSET_W'(run_longest - 1'b1);
    end
    if (state_q == ST_LINK_WRITE) begin
      head_page_q <= head_rdata;
    end
  end

  // Per-bank state
  logic count_take;

  assign count_take = response_valid_q && response_q.ok;

  brl_alloc_bank #(
      .NODE_FIRST_FRESH(NODE_RESERVE_PAGES),
      .RES_FIRST_FRESH (RES_RESERVE_PAGES)
  ) u_bank (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bank                   (bank),
      .class_set              (class_set),
      .class_clear            (class_clear),
      .class_index            (class_index),
      .fresh_take             (fresh_take),
      .class_nonempty         (class_nonempty),
      .fresh                  (fresh),
      .fresh_left             (fresh_left),
      .take_valid             (count_take),
      .take_bank              (req_q.bank),
      .take_size              (req_q.size),
      .give_valid             (free_accept),
      .give_bank              (lpmupd_alloc_free.bank),
      .give_size              (lpmupd_alloc_free.size),
      .alloc_cmd_free_words   (alloc_cmd_free_words),
      .alloc_cmd_largest_class(alloc_cmd_largest_class)
  );

  // Delete reserve and initialization pass
  brl_alloc_reserve u_reserve (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init                 (state_q == ST_INIT),
      .init_bank_q          (init_bank_q),
      .init_index_q         (init_index_q),
      .init_map_write       (init_map_write),
      .init_longest_position(init_longest_position),
      .init_free_map        (init_free_map),
      .init_link            (init_link),
      .init_class           (init_class),
      .bank                 (bank),
      .size                 (size),
      .take_read            (state_q == ST_RESERVE_READ),
      .take                 (state_q == ST_RESERVE_TAKE),
      .refill_read          (state_q == ST_REFILL_READ),
      .refill               (state_q == ST_REFILL),
      .refill_ptr           (release_ptr_q),
      .reserve_valid        (reserve_valid),
      .reserve_ptr          (reserve_ptr)
  );

  // Page and list RAMs
  brl_ram_1rw #(
      .DEPTH(TOTAL_PAGES),
      .WIDTH($bits(page_map_t))
  ) u_map_ram (
      .clk  (clk),
      .en   (map_en),
      .we   (map_we),
      .addr (map_addr),
      .wdata(map_wdata),
      .rdata(map_rdata)
  );

  brl_ram_1rw #(
      .DEPTH(TOTAL_PAGES),
      .WIDTH($bits(link_t))
  ) u_next_ram (
      .clk  (clk),
      .en   (next_en),
      .we   (next_we),
      .addr (next_addr),
      .wdata(next_wdata),
      .rdata(next_rdata)
  );

  brl_ram_1rw #(
      .DEPTH(TOTAL_PAGES),
      .WIDTH($bits(link_t))
  ) u_previous_ram (
      .clk  (clk),
      .en   (previous_en),
      .we   (previous_we),
      .addr (previous_addr),
      .wdata(previous_wdata),
      .rdata(previous_rdata)
  );

  brl_ram_1rw #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH(PAGE_W)
  ) u_head_ram (
      .clk  (clk),
      .en   (head_en),
      .we   (head_we),
      .addr (head_addr),
      .wdata(head_wdata),
      .rdata(head_rdata)
  );

  // Allocator response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
      response_q       <= '0;
    end else begin
      response_valid_q <= respond;
      if (respond) begin
        response_q <= response;
      end
    end
  end

  assign alloc_lpmupd_rsp_valid = response_valid_q;
  assign alloc_lpmupd_rsp       = response_q;

endmodule
