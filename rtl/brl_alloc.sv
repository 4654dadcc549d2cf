// Array allocator for the node banks and the result bank. We keep a LIFO free
// list per bank and size, linked through the first word of each free block,
// and serve one request at a time from the own-size list, the bump space or a
// split of the smallest larger block. Freed arrays wait in a quarantine FIFO
// for a full lookup latency before they rejoin a list or refill the delete reserve.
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

    output logic      [NUM_LEVELS-1:0] alloc_arb_node_valid,
    output node_acc_t [NUM_LEVELS-1:0] alloc_arb_node,
    input  logic      [NUM_LEVELS-1:0] arb_alloc_node_grant,
    output logic                       alloc_arb_res_valid,
    output res_acc_t                   alloc_arb_res,
    input  logic                       arb_alloc_res_grant,

    input node_word_t [NUM_LEVELS-1:0] pipe_upd_node_rdata,
    input res_word_t                   pipe_upd_res_rdata,

    output alloc_free_words_t alloc_cmd_free_words,
    output logic              alloc_busy
);

  // A delete that collapses a long path frees more arrays than this at once,
  // and the extra frees simply wait on free ready.
  localparam int QUARANTINE_DEPTH = 16;
  localparam int QUARANTINE_COUNT_W = $clog2(QUARANTINE_DEPTH + 1);

  // The stamp only has to span the quarantine. A head that waits long enough
  // for the age to wrap looks younger, which delays its release but never
  // shortens it.
  localparam int STAMP_W = $clog2(QUARANTINE_CLOCKS) + 2;

  typedef struct packed {
    logic [ALLOC_BANK_W-1:0] bank;
    logic [ALLOC_PTR_W-1:0]  ptr;
    logic [ALLOC_SIZE_W-1:0] size;
    logic                    quarantine;
    logic                    refill;
    logic [STAMP_W-1:0]      stamp;
  } quarantine_entry_t;

  typedef struct packed {
    logic                    own_valid;
    logic [ALLOC_PTR_W-1:0]  own_ptr;
    logic                    reserve_valid;
    logic [ALLOC_PTR_W-1:0]  reserve_ptr;
    logic                    bump_fits;
    logic [ALLOC_PTR_W-1:0]  bump_ptr;
    logic                    split_valid;
    logic [ALLOC_SIZE_W-1:0] split_size;
    logic [ALLOC_PTR_W-1:0]  split_ptr;
    logic                    refill_valid;
    logic [ALLOC_SIZE_W-1:0] refill_size;
    logic                    waiting;
  } plan_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PLAN,
    ST_ACT,
    ST_READ,
    ST_READ_DATA,
    ST_PUSH_PREP,
    ST_WRITE,
    ST_WAIT
  } state_e;

  state_e                                     state_q;
  state_e                                     state_d;

  // Current operation
  alloc_req_t                                 req_q;
  logic                                       req_pending_q;
  logic              [       ALLOC_PTR_W-1:0] rel_ptr_q;
  logic              [      ALLOC_SIZE_W-1:0] rel_size_q;
  logic                                       rel_refill_q;
  logic                                       op_release_q;
  logic              [      ALLOC_BANK_W-1:0] query_bank_q;
  logic              [      ALLOC_SIZE_W-1:0] query_size_q;
  plan_t                                      plan_q;
  plan_t                                      plan;
  logic              [      ALLOC_SIZE_W-1:0] pop_size_q;
  logic              [       ALLOC_PTR_W-1:0] push_ptr_q;
  logic              [      ALLOC_SIZE_W-1:0] push_size_q;

  logic                                       req_accept;
  logic                                       release_start;
  logic                                       replan_request;
  logic                                       load_plan;
  logic                                       set_pop_size;
  logic              [      ALLOC_SIZE_W-1:0] pop_size_d;
  logic                                       set_push;
  logic              [       ALLOC_PTR_W-1:0] push_ptr_d;
  logic              [      ALLOC_SIZE_W-1:0] push_size_d;

  // Link access
  logic                                       acc_valid_q;
  logic                                       acc_we_q;
  logic              [       ALLOC_PTR_W-1:0] acc_ptr_q;
  logic              [       ALLOC_PTR_W-1:0] acc_link_q;
  logic                                       acc_start;
  logic                                       acc_start_we;
  logic              [       ALLOC_PTR_W-1:0] acc_start_ptr;
  logic              [       ALLOC_PTR_W-1:0] acc_start_link;
  logic                                       acc_granted;
  logic              [       ALLOC_PTR_W-1:0] link_rdata;
  logic                                       link_next_valid;

  // Response
  logic                                       respond;
  alloc_rsp_t                                 respond_rsp;
  logic                                       rsp_valid_q;
  alloc_rsp_t                                 rsp_q;

  // Bank updates
  logic                                       pop_valid;
  logic                                       push_valid;
  logic                                       reserve_take;
  logic                                       reserve_fill;
  logic                                       bump_take;
  logic              [      ALLOC_SIZE_W-1:0] update_size;
  logic              [       ALLOC_PTR_W-1:0] update_ptr;

  // Quarantine
  logic              [           STAMP_W-1:0] now_q;
  logic                                       free_accept;
  quarantine_entry_t                          free_entry;
  quarantine_entry_t                          head_entry;
  logic                                       fifo_empty;
  logic                                       fifo_full;
  // The per-bank counts below say more than the FIFO count, which is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [QUARANTINE_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [           STAMP_W-1:0] head_age;
  logic                                       head_ripe;
  logic              [QUARANTINE_COUNT_W-1:0] bank_quarantine_q [ALLOC_BANKS];

  // Bank views, widened to the common pointer width
  logic                                       bank_own_valid    [ALLOC_BANKS];
  logic              [       ALLOC_PTR_W-1:0] bank_own_ptr      [ALLOC_BANKS];
  logic                                       bank_reserve_valid[ALLOC_BANKS];
  logic              [       ALLOC_PTR_W-1:0] bank_reserve_ptr  [ALLOC_BANKS];
  logic                                       bank_bump_fits    [ALLOC_BANKS];
  logic              [       ALLOC_PTR_W-1:0] bank_bump_ptr     [ALLOC_BANKS];
  logic                                       bank_split_valid  [ALLOC_BANKS];
  logic              [      ALLOC_SIZE_W-1:0] bank_split_size   [ALLOC_BANKS];
  logic              [       ALLOC_PTR_W-1:0] bank_split_ptr    [ALLOC_BANKS];
  logic                                       bank_refill_valid [ALLOC_BANKS];
  logic              [      ALLOC_SIZE_W-1:0] bank_refill_size  [ALLOC_BANKS];

  if (RES_SLOT_W > NH_W) begin : g_link_width_check
    $error("a result slot pointer must fit one result lane");
  end

  // Quarantine FIFO
  assign free_accept = lpmupd_alloc_free_valid && !fifo_full;
  assign alloc_lpmupd_free_ready = !fifo_full;

  always_comb begin
    free_entry.bank       = lpmupd_alloc_free.bank;
    free_entry.ptr        = lpmupd_alloc_free.ptr;
    free_entry.size       = lpmupd_alloc_free.size;
    free_entry.quarantine = lpmupd_alloc_free.quarantine;
    free_entry.refill     = lpmupd_alloc_free.refill;
    free_entry.stamp      = now_q;
  end

  brl_fifo #(
      .WIDTH($bits(quarantine_entry_t)),
      .DEPTH(QUARANTINE_DEPTH)
  ) u_quarantine (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_accept),
      .push_data(free_entry),
      .pop      (release_start),
      .pop_data (head_entry),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign head_age = STAMP_W'(now_q - head_entry.stamp);
  assign head_ripe = !fifo_empty
      && (!head_entry.quarantine || head_age >= STAMP_W'(QUARANTINE_CLOCKS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Entries per bank, so that an allocation knows whether waiting can help
  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_bank_quarantine
    logic enter;
    logic leave;

    assign enter = free_accept && int'(lpmupd_alloc_free.bank) == b;
    assign leave = release_start && int'(head_entry.bank) == b;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_quarantine_q[b] <= '0;
      end else if (enter != leave) begin
        bank_quarantine_q[b] <= enter ? bank_quarantine_q[b] + 1'b1 : bank_quarantine_q[b] - 1'b1;
      end
    end
  end

  // Per-bank state
  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_bank
    localparam bit IS_RES = b == RES_BANK;
    localparam int DEPTH = IS_RES ? RES_WORDS * RES_LANES : LEVEL_DEPTH[b%NUM_LEVELS];
    localparam int SIZES = IS_RES ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
    localparam int PTR_W = IS_RES ? RES_SLOT_W : NODE_PTR_W;

    logic             selected;
    logic             taken;
    logic             freed;
    logic [PTR_W-1:0] own_ptr;
    logic [PTR_W-1:0] reserve_ptr;
    logic [PTR_W-1:0] bump_ptr;
    logic [PTR_W-1:0] split_ptr;

    assign selected = int'(query_bank_q) == b;
    assign taken    = rsp_valid_q && rsp_q.ok && int'(req_q.bank) == b;
    assign freed    = free_accept && int'(lpmupd_alloc_free.bank) == b;

    brl_alloc_bank #(
        .DEPTH(DEPTH),
        .SIZES(SIZES),
        .PTR_W(PTR_W)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .query_size       (query_size_q),
        .own_valid        (bank_own_valid[b]),
        .own_ptr          (own_ptr),
        .reserve_valid    (bank_reserve_valid[b]),
        .reserve_ptr      (reserve_ptr),
        .bump_fits        (bank_bump_fits[b]),
        .bump_ptr         (bump_ptr),
        .split_valid      (bank_split_valid[b]),
        .split_size       (bank_split_size[b]),
        .split_ptr        (split_ptr),
        .refill_valid     (bank_refill_valid[b]),
        .refill_size      (bank_refill_size[b]),
        .pop_valid        (pop_valid && selected),
        .push_valid       (push_valid && selected),
        .reserve_take     (reserve_take && selected),
        .reserve_fill     (reserve_fill && selected),
        .bump_take        (bump_take && selected),
        .update_size      (update_size),
        .update_ptr       (update_ptr[PTR_W-1:0]),
        .update_link_valid(link_next_valid),
        .taken_valid      (taken),
        .taken_size       (req_q.size),
        .freed_valid      (freed),
        .freed_size       (lpmupd_alloc_free.size),
        .free_words       (alloc_cmd_free_words[b])
    );

    assign bank_own_ptr[b]     = ALLOC_PTR_W'(own_ptr);
    assign bank_reserve_ptr[b] = ALLOC_PTR_W'(reserve_ptr);
    assign bank_bump_ptr[b]    = ALLOC_PTR_W'(bump_ptr);
    assign bank_split_ptr[b]   = ALLOC_PTR_W'(split_ptr);
  end

  // Selected bank
  always_comb begin
    plan = '0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (int'(query_bank_q) == b) begin
        plan.own_valid     = bank_own_valid[b];
        plan.own_ptr       = bank_own_ptr[b];
        plan.reserve_valid = bank_reserve_valid[b];
        plan.reserve_ptr   = bank_reserve_ptr[b];
        plan.bump_fits     = bank_bump_fits[b];
        plan.bump_ptr      = bank_bump_ptr[b];
        plan.split_valid   = bank_split_valid[b];
        plan.split_size    = bank_split_size[b];
        plan.split_ptr     = bank_split_ptr[b];
        plan.refill_valid  = bank_refill_valid[b];
        plan.refill_size   = bank_refill_size[b];
        plan.waiting       = bank_quarantine_q[b] != '0;
      end
    end
  end

  // Sequencer
  assign alloc_lpmupd_req_ready = state_q == ST_IDLE;
  assign alloc_busy = (state_q != ST_IDLE) | ~fifo_empty;
  assign req_accept = lpmupd_alloc_req_valid && state_q == ST_IDLE;

  always_comb begin
    state_d        = state_q;
    release_start  = 1'b0;
    replan_request = 1'b0;
    load_plan      = 1'b0;
    respond        = 1'b0;
    respond_rsp    = '0;
    acc_start      = 1'b0;
    acc_start_we   = 1'b0;
    acc_start_ptr  = '0;
    acc_start_link = '0;
    set_pop_size   = 1'b0;
    pop_size_d     = '0;
    set_push       = 1'b0;
    push_ptr_d     = '0;
    push_size_d    = '0;
    pop_valid      = 1'b0;
    push_valid     = 1'b0;
    reserve_take   = 1'b0;
    reserve_fill   = 1'b0;
    bump_take      = 1'b0;
    update_size    = '0;
    update_ptr     = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (req_accept) begin
          state_d = ST_PLAN;
        end else if (head_ripe) begin
          release_start = 1'b1;
          state_d = ST_PLAN;
        end
      end

      ST_PLAN: begin
        load_plan = 1'b1;
        state_d   = ST_ACT;
      end

      ST_ACT: begin
        if (!op_release_q) begin
          // A delete takes its own size's list ahead of the reserve. Taking the
          // reserve first would make the refill split the delete's freed array,
          // and a route that flaps would break every larger block into small ones.
          if (req_q.for_delete && plan_q.reserve_valid && !plan_q.own_valid) begin
            reserve_take = 1'b1;
            update_size = req_q.size;
            respond = 1'b1;
            respond_rsp = '{ok: 1'b1, ptr: plan_q.reserve_ptr};
            state_d = ST_IDLE;
          end else if (plan_q.own_valid) begin
            acc_start = 1'b1;
            acc_start_ptr = plan_q.own_ptr;
            set_pop_size = 1'b1;
            pop_size_d = req_q.size;
            state_d = ST_READ;
          end else if (plan_q.bump_fits) begin
            bump_take = 1'b1;
            update_size = req_q.size;
            respond = 1'b1;
            respond_rsp = '{ok: 1'b1, ptr: plan_q.bump_ptr};
            state_d = ST_IDLE;
          end else if (plan_q.split_valid) begin
            acc_start = 1'b1;
            acc_start_ptr = plan_q.split_ptr;
            set_pop_size = 1'b1;
            pop_size_d = plan_q.split_size;
            state_d = ST_READ;
          end else if (plan_q.waiting) begin
            state_d = ST_WAIT;
          end else begin
            respond = 1'b1;
            respond_rsp = '{ok: 1'b0, ptr: '0};
            state_d = ST_IDLE;
          end
        end else if (rel_refill_q && plan_q.refill_valid) begin
          reserve_fill = 1'b1;
          update_size  = plan_q.refill_size;
          update_ptr   = rel_ptr_q;
          if (rel_size_q != plan_q.refill_size) begin
            set_push    = 1'b1;
            push_ptr_d  = rel_ptr_q + ALLOC_PTR_W'(plan_q.refill_size);
            push_size_d = rel_size_q - plan_q.refill_size;
            state_d     = ST_PUSH_PREP;
          end else if (req_pending_q) begin
            replan_request = 1'b1;
            state_d = ST_PLAN;
          end else begin
            state_d = ST_IDLE;
          end
        end else begin
          set_push    = 1'b1;
          push_ptr_d  = rel_ptr_q;
          push_size_d = rel_size_q;
          state_d     = ST_PUSH_PREP;
        end
      end

      ST_READ: begin
        if (acc_granted) begin
          state_d = ST_READ_DATA;
        end
      end

      // The popped block goes out at once. A split pushes its remainder after
      // the response, which is safe because the requester writes only the
      // words it was given.
      ST_READ_DATA: begin
        pop_valid = 1'b1;
        update_size = pop_size_q;
        update_ptr = link_rdata;
        respond = 1'b1;
        respond_rsp = '{ok: 1'b1, ptr: acc_ptr_q};
        if (pop_size_q != req_q.size) begin
          set_push    = 1'b1;
          push_ptr_d  = acc_ptr_q + ALLOC_PTR_W'(req_q.size);
          push_size_d = pop_size_q - req_q.size;
          state_d     = ST_PUSH_PREP;
        end else begin
          state_d = ST_IDLE;
        end
      end

      // The bank view follows the push size from this clock on
      ST_PUSH_PREP: begin
        acc_start = 1'b1;
        acc_start_we = 1'b1;
        acc_start_ptr = push_ptr_q;
        acc_start_link = plan.own_valid ? plan.own_ptr : push_ptr_q;
        state_d = ST_WRITE;
      end

      ST_WRITE: begin
        if (acc_granted) begin
          push_valid  = 1'b1;
          update_size = push_size_q;
          update_ptr  = push_ptr_q;
          if (op_release_q && req_pending_q) begin
            replan_request = 1'b1;
            state_d = ST_PLAN;
          end else begin
            state_d = ST_IDLE;
          end
        end
      end

      ST_WAIT: begin
        if (head_ripe) begin
          release_start = 1'b1;
          state_d = ST_PLAN;
        end else if (!plan.waiting) begin
          replan_request = 1'b1;
          state_d = ST_PLAN;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Operation registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q         <= '0;
      req_pending_q <= 1'b0;
      rel_ptr_q     <= '0;
      rel_size_q    <= '0;
      rel_refill_q  <= 1'b0;
      op_release_q  <= 1'b0;
      query_bank_q  <= '0;
      query_size_q  <= '0;
    end else begin
      if (req_accept) begin
        req_q <= lpmupd_alloc_req;
      end
      if (req_accept) begin
        req_pending_q <= 1'b1;
      end else if (respond) begin
        req_pending_q <= 1'b0;
      end
      if (release_start) begin
        rel_ptr_q    <= head_entry.ptr;
        rel_size_q   <= head_entry.size;
        rel_refill_q <= head_entry.refill;
      end
      if (req_accept || replan_request) begin
        op_release_q <= 1'b0;
      end else if (release_start) begin
        op_release_q <= 1'b1;
      end
      if (req_accept) begin
        query_bank_q <= lpmupd_alloc_req.bank;
        query_size_q <= lpmupd_alloc_req.size;
      end else if (replan_request) begin
        query_bank_q <= req_q.bank;
        query_size_q <= req_q.size;
      end else if (release_start) begin
        query_bank_q <= head_entry.bank;
        query_size_q <= head_entry.size;
      end else if (set_push) begin
        query_size_q <= push_size_d;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q      <= '0;
      pop_size_q  <= '0;
      push_ptr_q  <= '0;
      push_size_q <= '0;
    end else begin
      if (load_plan) begin
        plan_q <= plan;
      end
      if (set_pop_size) begin
        pop_size_q <= pop_size_d;
      end
      if (set_push) begin
        push_ptr_q  <= push_ptr_d;
        push_size_q <= push_size_d;
      end
    end
  end

  // Link access, held until granted
  assign acc_granted = acc_valid_q
      && (query_bank_q == ALLOC_BANK_W'(RES_BANK) ? arb_alloc_res_grant
                                                  : arb_alloc_node_grant[query_bank_q[3:0]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_we_q    <= 1'b0;
      acc_ptr_q   <= '0;
      acc_link_q  <= '0;
    end else begin
      if (acc_start) begin
        acc_valid_q <= 1'b1;
      end else if (acc_granted) begin
        acc_valid_q <= 1'b0;
      end
      if (acc_start) begin
        acc_we_q   <= acc_start_we;
        acc_ptr_q  <= acc_start_ptr;
        acc_link_q <= acc_start_link;
      end
    end
  end

  // A free block's first word holds the next block of its list, and a link
  // that points back at its own block ends the list.
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_node_port
    assign alloc_arb_node_valid[level] = acc_valid_q && int'(query_bank_q) == level;

    always_comb begin
      alloc_arb_node[level]                 = '0;
      alloc_arb_node[level].we              = acc_we_q;
      alloc_arb_node[level].addr            = acc_ptr_q[NODE_PTR_W-1:0];
      alloc_arb_node[level].wdata.child_ptr = acc_link_q[NODE_PTR_W-1:0];
    end
  end

  assign alloc_arb_res_valid = acc_valid_q && query_bank_q == ALLOC_BANK_W'(RES_BANK);

  always_comb begin
    alloc_arb_res = '0;
    for (int lane = 0; lane < RES_LANES; lane++) begin
      alloc_arb_res.lane_we[lane] = acc_we_q && int'(acc_ptr_q[1:0]) == lane;
      alloc_arb_res.wdata[lane]   = NH_W'(acc_link_q[RES_SLOT_W-1:0]);
    end
    alloc_arb_res.addr = acc_ptr_q[RES_SLOT_W-1:2];
  end

  // Read data is ours only in the clock after our own granted read
  always_comb begin
    if (query_bank_q == ALLOC_BANK_W'(RES_BANK)) begin
      link_rdata = ALLOC_PTR_W'(pipe_upd_res_rdata[acc_ptr_q[1:0]][RES_SLOT_W-1:0]);
    end else begin
      link_rdata = ALLOC_PTR_W'(pipe_upd_node_rdata[query_bank_q[3:0]].child_ptr);
    end
  end

  assign link_next_valid = link_rdata != acc_ptr_q;

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= respond;
      if (respond) begin
        rsp_q <= respond_rsp;
      end
    end
  end

  assign alloc_lpmupd_rsp_valid = rsp_valid_q;
  assign alloc_lpmupd_rsp       = rsp_q;

endmodule
