// ACL cleanup after a commit. Stage writes record their bucket in a list RAM.
// Once the last lookup of the old version has passed the compares, we clean
// the stash in one clock, then read every listed bucket and write it back only
// where its inactive live bits differ from the active ones. A batch that
// overflows the list sweeps every bucket of the tuples it touched instead.
module brl_acl_clean
  import brl_pkg::*;
#(
    parameter  int LIST_DEPTH    = 2048,
    localparam int TUPLE_INDEX_W = NUM_TUPLES > 1 ? $clog2(NUM_TUPLES) : 1,
    localparam int FREED_W       = $clog2(ACL_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic upd_clean_start,
    input logic upd_clean_version,

    input logic                     upd_clean_record_valid,
    input logic                     upd_clean_record_way,
    input logic [TUPLE_INDEX_W-1:0] upd_clean_record_tuple,
    input logic [       ACL_AW-1:0] upd_clean_record_addr,

    output logic                            clean_upd_issue,
    output logic                            clean_upd_issue_write,
    output logic                            clean_upd_issue_way,
    output logic        [TUPLE_INDEX_W-1:0] clean_upd_issue_tuple,
    output logic        [       ACL_AW-1:0] clean_upd_issue_addr,
    input  logic        [              1:0] upd_clean_grant,
    input  logic        [              1:0] upd_clean_land,
    input  acl_bucket_t [              1:0] upd_clean_bucket,

    output logic                     clean_upd_stash,
    output logic                     clean_upd_free_valid,
    output logic [TUPLE_INDEX_W-1:0] clean_upd_free_tuple,
    output logic [      FREED_W-1:0] clean_upd_free_count,
    output logic                     clean_upd_busy
);

  localparam int LIST_AW = $clog2(LIST_DEPTH);
  localparam int LIST_COUNT_W = LIST_AW + 1;
  localparam int DRAIN_W = $clog2(ACL_DRAIN_CLOCKS + 3);
  localparam int SWEEP_W = TUPLE_INDEX_W + ACL_AW + 1;

  // We wait two clocks beyond the probe drain time before any write, because
  // the last lookup of the old version enters cycle 0 in the clock after the
  // flip.
  localparam logic [DRAIN_W-1:0] DRAIN_WAIT = DRAIN_W'(ACL_DRAIN_CLOCKS + 2);

  typedef enum logic [2:0] {
    CLEAN_IDLE,
    CLEAN_DRAIN,
    CLEAN_STASH,
    CLEAN_NEXT,
    CLEAN_FETCH,
    CLEAN_READ,
    CLEAN_WRITE
  } clean_state_e;

  typedef struct packed {
    logic                     way;
    logic [TUPLE_INDEX_W-1:0] tuple;
    logic [ACL_AW-1:0]        addr;
  } bucket_location_t;

  clean_state_e                        state_q;
  logic             [     DRAIN_W-1:0] drain_count_q;
  logic                                version_q;
  logic             [  NUM_TUPLES-1:0] touched_q;
  logic                                overflow_q;
  logic             [LIST_COUNT_W-1:0] list_count_q;
  logic             [LIST_COUNT_W-1:0] index_q;
  logic             [     SWEEP_W-1:0] sweep_q;
  logic                                sweep_end_q;
  bucket_location_t                    current_q;
  logic             [     FREED_W-1:0] freed_q;

  logic                                finish;
  logic                                list_full;
  logic                                list_enable;
  logic                                list_write;
  logic             [     LIST_AW-1:0] list_addr;
  bucket_location_t                    list_wdata;
  bucket_location_t                    list_rdata;
  bucket_location_t                    sweep_bucket;
  logic                                sweep_last;
  logic             [ TUPLE_INDEX_W:0] first_tuple;
  logic             [ TUPLE_INDEX_W:0] following_tuple;
  acl_bucket_t                         bucket;
  logic                                changed;
  logic             [     FREED_W-1:0] freed;

  function automatic logic [TUPLE_INDEX_W:0] next_touched(input logic [NUM_TUPLES-1:0] touched,
                                                          input int after);
    logic [TUPLE_INDEX_W:0] found;
    found = '0;
    for (int tuple = NUM_TUPLES - 1; tuple >= 0; tuple--) begin
      if (tuple > after && touched[tuple]) begin
        found = {1'b1, TUPLE_INDEX_W'(tuple)};
      end
    end
    return found;
  endfunction

  assign clean_upd_busy = state_q != CLEAN_IDLE;
  assign clean_upd_stash = state_q == CLEAN_STASH;
  assign finish = state_q == CLEAN_NEXT && (overflow_q ? sweep_end_q : index_q == list_count_q);

  // Written buckets
  assign list_full = list_count_q == LIST_COUNT_W'(LIST_DEPTH);
  assign list_write = upd_clean_record_valid && !list_full;
  assign list_enable = list_write || state_q == CLEAN_NEXT && !overflow_q;
  assign list_addr = list_write ? list_count_q[LIST_AW-1:0] : index_q[LIST_AW-1:0];
  assign list_wdata = '{
          way: upd_clean_record_way,
          tuple: upd_clean_record_tuple,
          addr: upd_clean_record_addr
      };

  brl_ram_1rw #(
      .DEPTH(LIST_DEPTH),
      .WIDTH($bits(bucket_location_t))
  ) u_list (
      .clk  (clk),
      .en   (list_enable),
      .we   (list_write),
      .addr (list_addr),
      .wdata(list_wdata),
      .rdata(list_rdata)
  );

  // List count and overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q    <= '0;
      overflow_q   <= 1'b0;
      list_count_q <= '0;
    end else if (finish) begin
      touched_q    <= '0;
      overflow_q   <= 1'b0;
      list_count_q <= '0;
    end else if (upd_clean_record_valid) begin
      touched_q[upd_clean_record_tuple] <= 1'b1;
      if (list_full) begin
        overflow_q <= 1'b1;
      end else begin
        list_count_q <= list_count_q + 1'b1;
      end
    end
  end

  // Overflow sweep, ways first
  assign first_tuple = next_touched(touched_q, -1);
  assign following_tuple = next_touched(touched_q, int'(sweep_q[SWEEP_W-1-:TUPLE_INDEX_W]));
  assign sweep_bucket = '{
          way: sweep_q[0],
          tuple: sweep_q[SWEEP_W-1-:TUPLE_INDEX_W],
          addr: sweep_q[ACL_AW:1]
      };
  assign sweep_last = sweep_q[ACL_AW:0] == '1;

  // Changed and freed entries
  always_comb begin
    bucket  = upd_clean_bucket[current_q.way];
    changed = 1'b0;
    freed   = '0;
    for (int entry = 0; entry < ACL_ENTRIES; entry++) begin
      if (bucket[entry].live[!version_q] != bucket[entry].live[version_q]) begin
        changed = 1'b1;
      end
      if (bucket[entry].live[!version_q] && !bucket[entry].live[version_q]) begin
        freed = freed + 1'b1;
      end
    end
  end

  // Bank requests
  always_comb begin
    clean_upd_issue       = 1'b0;
    clean_upd_issue_write = 1'b0;
    clean_upd_issue_way   = current_q.way;
    clean_upd_issue_tuple = current_q.tuple;
    clean_upd_issue_addr  = current_q.addr;
    unique case (state_q)
      CLEAN_NEXT: begin
        clean_upd_issue       = overflow_q && !sweep_end_q;
        clean_upd_issue_way   = sweep_bucket.way;
        clean_upd_issue_tuple = sweep_bucket.tuple;
        clean_upd_issue_addr  = sweep_bucket.addr;
      end
      CLEAN_FETCH: begin
        clean_upd_issue       = 1'b1;
        clean_upd_issue_way   = list_rdata.way;
        clean_upd_issue_tuple = list_rdata.tuple;
        clean_upd_issue_addr  = list_rdata.addr;
      end
      CLEAN_READ: begin
        clean_upd_issue       = upd_clean_land[current_q.way] && changed;
        clean_upd_issue_write = 1'b1;
      end
      default: ;
    endcase
  end

  // Freed entries
  assign clean_upd_free_valid = state_q == CLEAN_WRITE && upd_clean_grant[current_q.way]
                              && freed_q != '0;
  assign clean_upd_free_tuple = current_q.tuple;
  assign clean_upd_free_count = freed_q;

  // Cleanup sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= CLEAN_IDLE;
      drain_count_q <= '0;
      version_q     <= 1'b0;
      index_q       <= '0;
      sweep_q       <= '0;
      sweep_end_q   <= 1'b1;
      current_q     <= '0;
      freed_q       <= '0;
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
          state_q     <= CLEAN_NEXT;
          index_q     <= '0;
          sweep_q     <= {first_tuple[TUPLE_INDEX_W-1:0], (ACL_AW + 1)'(0)};
          sweep_end_q <= !first_tuple[TUPLE_INDEX_W];
        end
        CLEAN_NEXT: begin
          if (finish) begin
            state_q <= CLEAN_IDLE;
          end else if (overflow_q) begin
            state_q   <= CLEAN_READ;
            current_q <= sweep_bucket;
            sweep_q   <= sweep_q + 1'b1;
            if (sweep_last) begin
              sweep_q     <= {following_tuple[TUPLE_INDEX_W-1:0], (ACL_AW + 1)'(0)};
              sweep_end_q <= !following_tuple[TUPLE_INDEX_W];
            end
          end else begin
            state_q <= CLEAN_FETCH;
            index_q <= index_q + 1'b1;
          end
        end
        CLEAN_FETCH: begin
          state_q   <= CLEAN_READ;
          current_q <= list_rdata;
        end
        CLEAN_READ: begin
          if (upd_clean_land[current_q.way]) begin
            state_q <= changed ? CLEAN_WRITE : CLEAN_NEXT;
            freed_q <= freed;
          end
        end
        CLEAN_WRITE: begin
          if (upd_clean_grant[current_q.way]) begin
            state_q <= CLEAN_NEXT;
          end
        end
        default: state_q <= CLEAN_IDLE;
      endcase
    end
  end

endmodule
