// ACL cleanup after a commit. Once the last lookup of the old version has
// passed the compares, we copy the active live bit into the inactive one in
// every bucket written since the previous commit, with one walker per way.
// Written buckets are kept in a short list per way. When a list overflows,
// both walkers sweep every bucket of the tuples touched instead.
module brl_acl_clean
  import brl_pkg::*;
#(
    parameter  int LIST_DEPTH  = 16,
    localparam int TUPLE_IDX_W = NUM_TUPLES > 1 ? $clog2(NUM_TUPLES) : 1,
    localparam int FREED_W     = $clog2(ACL_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic upd_clean_start,
    input logic upd_clean_version,

    input logic [1:0]                  upd_clean_record_valid,
    input logic [1:0][TUPLE_IDX_W-1:0] upd_clean_record_tuple,
    input logic [1:0][     ACL_AW-1:0] upd_clean_record_addr,

    output logic        [1:0]                  clean_upd_issue,
    output logic        [1:0][TUPLE_IDX_W-1:0] clean_upd_issue_tuple,
    output acl_acc_t    [1:0]                  clean_upd_issue_acc,
    input  logic        [1:0]                  upd_clean_grant,
    input  logic        [1:0]                  upd_clean_land,
    input  acl_bucket_t [1:0]                  upd_clean_bucket,

    output logic                        clean_upd_stash,
    output logic [1:0]                  clean_upd_free_valid,
    output logic [1:0][TUPLE_IDX_W-1:0] clean_upd_free_tuple,
    output logic [1:0][    FREED_W-1:0] clean_upd_free_count,
    output logic                        clean_upd_finish,
    output logic                        clean_upd_busy
);

  localparam int LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam int LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int DRAIN_W = $clog2(ACL_DRAIN_CLOCKS + 3);

  // The last lookup of the old version enters cycle 0 in the clock after the
  // flip, so we add two clocks to the probe's drain time before any write.
  localparam logic [DRAIN_W-1:0] DRAIN_WAIT = DRAIN_W'(ACL_DRAIN_CLOCKS + 2);

  typedef enum logic [1:0] {
    CLEAN_IDLE,
    CLEAN_DRAIN,
    CLEAN_STASH,
    CLEAN_WALK
  } clean_state_e;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_NEXT,
    WALK_READ,
    WALK_WRITE
  } walk_state_e;

  typedef struct packed {
    logic [TUPLE_IDX_W-1:0] tuple;
    logic [ACL_AW-1:0]      addr;
  } bucket_ref_t;

  clean_state_e                                    state_q;
  logic         [   DRAIN_W-1:0]                   drain_count_q;
  logic                                            version_q;
  logic         [NUM_TUPLES-1:0]                   touched_q;
  logic                                            overflow_q;
  bucket_ref_t  [           1:0][  LIST_DEPTH-1:0] list_q;
  logic         [           1:0][LIST_COUNT_W-1:0] list_count_q;
  walk_state_e  [           1:0]                   walk_state_q;
  logic                                            walks_done;
  logic         [           1:0]                   record_seen;
  logic         [           1:0]                   record_new;
  logic         [           1:0]                   list_full;

  function automatic logic [TUPLE_IDX_W:0] next_touched(input logic [NUM_TUPLES-1:0] touched,
                                                        input int after);
    logic [TUPLE_IDX_W:0] found;
    found = '0;
    for (int tuple = NUM_TUPLES - 1; tuple >= 0; tuple--) begin
      if (tuple > after && touched[tuple]) begin
        found = {1'b1, TUPLE_IDX_W'(tuple)};
      end
    end
    return found;
  endfunction

  assign clean_upd_busy   = state_q != CLEAN_IDLE;
  assign clean_upd_stash  = state_q == CLEAN_STASH;
  assign walks_done       = walk_state_q[0] == WALK_IDLE && walk_state_q[1] == WALK_IDLE;
  assign clean_upd_finish = state_q == CLEAN_WALK && walks_done;

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= CLEAN_IDLE;
      drain_count_q <= '0;
      version_q     <= 1'b0;
    end else begin
      unique case (state_q)
        CLEAN_IDLE: begin
          if (upd_clean_start) begin
            state_q       <= CLEAN_DRAIN;
            drain_count_q <= DRAIN_WAIT;
            version_q     <= upd_clean_version;
          end
        end
        CLEAN_DRAIN: begin
          drain_count_q <= drain_count_q - 1'b1;
          if (drain_count_q == '0) begin
            state_q <= CLEAN_STASH;
          end
        end
        CLEAN_STASH: begin
          state_q <= CLEAN_WALK;
        end
        CLEAN_WALK: begin
          if (walks_done) begin
            state_q <= CLEAN_IDLE;
          end
        end
        default: state_q <= CLEAN_IDLE;
      endcase
    end
  end

  // Written buckets
  always_comb begin
    for (int way = 0; way < 2; way++) begin
      record_seen[way] = 1'b0;
      for (int index = 0; index < LIST_DEPTH; index++) begin
        if (LIST_COUNT_W'(index) < list_count_q[way]
            && list_q[way][index].tuple == upd_clean_record_tuple[way]
            && list_q[way][index].addr == upd_clean_record_addr[way]) begin
          record_seen[way] = 1'b1;
        end
      end
      record_new[way] = upd_clean_record_valid[way] && !record_seen[way];
      list_full[way]  = list_count_q[way] == LIST_COUNT_W'(LIST_DEPTH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q    <= '0;
      overflow_q   <= 1'b0;
      list_count_q <= '0;
    end else if (clean_upd_finish) begin
      touched_q    <= '0;
      overflow_q   <= 1'b0;
      list_count_q <= '0;
    end else begin
      for (int way = 0; way < 2; way++) begin
        if (upd_clean_record_valid[way]) begin
          touched_q[upd_clean_record_tuple[way]] <= 1'b1;
        end
        if (record_new[way] && list_full[way]) begin
          overflow_q <= 1'b1;
        end
        if (record_new[way] && !list_full[way]) begin
          list_count_q[way] <= list_count_q[way] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int way = 0; way < 2; way++) begin
      if (record_new[way] && !list_full[way]) begin
        list_q[way][LIST_IDX_W'(list_count_q[way])] <= '{
            tuple: upd_clean_record_tuple[way],
            addr: upd_clean_record_addr[way]
        };
      end
    end
  end

  // Walkers, one per way
  for (genvar way = 0; way < 2; way++) begin : g_walk
    logic        [LIST_COUNT_W-1:0] index_q;
    logic        [ TUPLE_IDX_W-1:0] sweep_tuple_q;
    logic        [      ACL_AW-1:0] sweep_addr_q;
    logic                           sweep_end_q;
    logic        [ TUPLE_IDX_W-1:0] cur_tuple_q;
    logic        [      ACL_AW-1:0] cur_addr_q;
    logic        [     FREED_W-1:0] freed_q;
    logic        [   TUPLE_IDX_W:0] first_tuple;
    logic        [   TUPLE_IDX_W:0] following_tuple;
    bucket_ref_t                    target;
    logic                           target_valid;
    acl_bucket_t                    cleaned;
    logic                           changed;
    logic        [     FREED_W-1:0] freed;

    assign first_tuple     = next_touched(touched_q, -1);
    assign following_tuple = next_touched(touched_q, int'(sweep_tuple_q));

    // Next bucket to visit
    always_comb begin
      if (overflow_q) begin
        target_valid = !sweep_end_q;
        target       = '{tuple: sweep_tuple_q, addr: sweep_addr_q};
      end else begin
        target_valid = index_q != list_count_q[way];
        target       = list_q[way][LIST_IDX_W'(index_q)];
      end
    end

    // Live bits of the new inactive version follow the active one
    always_comb begin
      cleaned = upd_clean_bucket[way];
      changed = 1'b0;
      freed   = '0;
      for (int entry = 0; entry < ACL_ENTRIES; entry++) begin
        if (cleaned[entry].live[~version_q] != cleaned[entry].live[version_q]) begin
          changed = 1'b1;
        end
        if (cleaned[entry].live[~version_q] && !cleaned[entry].live[version_q]) begin
          freed = freed + 1'b1;
        end
        cleaned[entry].live[~version_q] = cleaned[entry].live[version_q];
      end
    end

    always_comb begin
      clean_upd_issue[way]       = 1'b0;
      clean_upd_issue_tuple[way] = target.tuple;
      clean_upd_issue_acc[way]   = '{we: 1'b0, addr: target.addr, wdata: '0};
      unique case (walk_state_q[way])
        WALK_NEXT: begin
          clean_upd_issue[way] = target_valid;
        end
        WALK_READ: begin
          clean_upd_issue[way]       = upd_clean_land[way] && changed;
          clean_upd_issue_tuple[way] = cur_tuple_q;
          clean_upd_issue_acc[way]   = '{we: 1'b1, addr: cur_addr_q, wdata: cleaned};
        end
        default: ;
      endcase
    end

    assign clean_upd_free_valid[way] = walk_state_q[way] == WALK_WRITE && upd_clean_grant[way]
                                     && freed_q != '0;
    assign clean_upd_free_tuple[way] = cur_tuple_q;
    assign clean_upd_free_count[way] = freed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_state_q[way] <= WALK_IDLE;
        index_q           <= '0;
        sweep_tuple_q     <= '0;
        sweep_addr_q      <= '0;
        sweep_end_q       <= 1'b1;
        cur_tuple_q       <= '0;
        cur_addr_q        <= '0;
        freed_q           <= '0;
      end else begin
        unique case (walk_state_q[way])
          WALK_IDLE: begin
            if (state_q == CLEAN_STASH) begin
              walk_state_q[way] <= WALK_NEXT;
              index_q           <= '0;
              sweep_tuple_q     <= first_tuple[TUPLE_IDX_W-1:0];
              sweep_addr_q      <= '0;
              sweep_end_q       <= !first_tuple[TUPLE_IDX_W];
            end
          end
          WALK_NEXT: begin
            if (!target_valid) begin
              walk_state_q[way] <= WALK_IDLE;
            end else begin
              walk_state_q[way] <= WALK_READ;
              cur_tuple_q       <= target.tuple;
              cur_addr_q        <= target.addr;
              if (!overflow_q) begin
                index_q <= index_q + 1'b1;
              end else begin
                sweep_addr_q <= sweep_addr_q + 1'b1;
                if (sweep_addr_q == ACL_AW'(ACL_BUCKETS - 1)) begin
                  sweep_tuple_q <= following_tuple[TUPLE_IDX_W-1:0];
                  sweep_end_q   <= !following_tuple[TUPLE_IDX_W];
                end
              end
            end
          end
          WALK_READ: begin
            if (upd_clean_land[way]) begin
              walk_state_q[way] <= changed ? WALK_WRITE : WALK_NEXT;
              freed_q           <= freed;
            end
          end
          WALK_WRITE: begin
            if (upd_clean_grant[way]) begin
              walk_state_q[way] <= WALK_NEXT;
            end
          end
          default: walk_state_q[way] <= WALK_IDLE;
        endcase
      end
    end
  end

endmodule
