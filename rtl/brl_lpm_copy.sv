// Copy-on-write of one child or result array for brl_lpm_upd. We stream the
// old array into the new one word by word, with one entry inserted at or
// removed from its rank, so only the last one or two old words are held. A
// result array may start in any lane, so a new result word can draw on two old
// words, and we keep both in a two-word window.
module brl_lpm_copy
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Array description, held by the caller while the copy runs
    input  logic                          copy_start,
    input  logic                          copy_res,
    input  logic       [             3:0] copy_level,
    input  logic                          copy_insert,
    input  logic       [ ALLOC_PTR_W-1:0] copy_old_ptr,
    input  logic       [ ALLOC_PTR_W-1:0] copy_new_ptr,
    input  logic       [ALLOC_SIZE_W-1:0] copy_new_size,
    input  logic       [ALLOC_SIZE_W-1:0] copy_rank,
    input  node_word_t                    copy_insert_node,
    input  logic       [        NH_W-1:0] copy_insert_nh,
    output logic                          copy_busy,

    // Bank requests
    output logic      copy_node_valid,
    output node_acc_t copy_node,
    input  logic      copy_node_grant,
    output logic      copy_res_valid,
    output res_acc_t  copy_res_acc,
    input  logic      copy_res_grant,

    // Bank read data
    input node_word_t [NUM_LEVELS-1:0] pipe_upd_node_rdata,
    input res_word_t                   pipe_upd_res_rdata
);

  localparam int POSITION_W = 7;
  localparam int INDEX_W = 5;
  localparam int NODE_W = $bits(node_word_t);
  localparam int RES_W = $bits(res_word_t);
  localparam int WORD_W = NODE_W > RES_W ? NODE_W : RES_W;
  localparam int REQ_AW = NODE_PTR_W > RES_AW ? NODE_PTR_W : RES_AW;

  // A new lane takes one of the eight window slots or the new next hop
  localparam int SOURCES = 2 * RES_LANES + 1;

  // Ages of a read whose data is still more than one clock away
  localparam logic [UPD_READ_CLOCKS-1:0] EARLY_AGES = {UPD_READ_CLOCKS{1'b1}} >> 1;

  // Old position feeding new position j
  function automatic logic [POSITION_W-1:0] source_position(
      input logic [POSITION_W-1:0] j, input logic [ALLOC_SIZE_W-1:0] rank, input logic insert);
    if (j < POSITION_W'(rank)) begin
      return j;
    end else if (insert) begin
      return j - 1'b1;
    end
    return j + 1'b1;
  endfunction

  logic                              req_valid_q;
  logic                              req_we_q;
  logic [   REQ_AW-1:0]              req_addr_q;
  logic                              req_grant;
  logic [  INDEX_W-1:0]              new_index_q;
  logic [  INDEX_W-1:0]              old_index_q;
  logic                              node_read_q;
  logic [          1:0][ WORD_W-1:0] window_q;
  logic [RES_LANES-1:0]              lane_we_q;
  logic [RES_LANES-1:0][SOURCES-1:0] lane_source_q;

  assign req_grant = req_valid_q && (copy_res ? copy_res_grant : copy_node_grant);

  // Read data in flight
  logic [UPD_READ_CLOCKS-1:0] read_age_q;
  logic                       rdata_valid;
  logic                       read_early;

  assign rdata_valid = read_age_q[UPD_READ_CLOCKS-1];
  assign read_early  = (read_age_q & EARLY_AGES) != '0;

  // Offsets and sizes
  logic [POSITION_W-1:0] old_offset;
  logic [POSITION_W-1:0] new_offset;
  logic [POSITION_W-1:0] new_size;
  logic [   INDEX_W-1:0] write_total;
  logic                  insert_here;

  assign old_offset = copy_res ? POSITION_W'(copy_old_ptr[1:0]) : '0;
  assign new_offset = copy_res ? POSITION_W'(copy_new_ptr[1:0]) : '0;
  assign new_size = POSITION_W'(copy_new_size);
  assign write_total = copy_res ? INDEX_W'((new_offset + new_size - 1'b1) >> 2) + 1'b1 :
      INDEX_W'(new_size);
  assign insert_here = copy_insert && (POSITION_W'(new_index_q) == POSITION_W'(copy_rank));

  // Old words the next write needs
  logic [POSITION_W-1:0] last_position;
  logic [POSITION_W-1:0] last_source;
  logic                  source_none;
  logic [POSITION_W-1:0] last_word;
  logic                  read_needed;

  always_comb begin
    last_position = {new_index_q, 2'b11} - new_offset;
    if (last_position >= new_size) begin
      last_position = new_size - 1'b1;
    end
    source_none = copy_insert && (last_position == POSITION_W'(copy_rank)) && (last_position == '0);
    if (copy_insert && last_position == POSITION_W'(copy_rank)) begin
      last_source = last_position - 1'b1;
    end else begin
      last_source = source_position(last_position, copy_rank, copy_insert);
    end
    last_word = (old_offset + last_source) >> 2;
    if (copy_res) begin
      read_needed = !source_none && (POSITION_W'(old_index_q) <= last_word);
    end else begin
      read_needed = !insert_here && !node_read_q;
    end
  end

  // Lanes of the next result word
  logic [RES_LANES-1:0]              lane_we;
  logic [RES_LANES-1:0][SOURCES-1:0] lane_source;

  always_comb begin
    for (int lane = 0; lane < RES_LANES; lane++) begin
      logic [POSITION_W-1:0] j;
      logic [POSITION_W-1:0] old_slot;
      j = {new_index_q, 2'(lane)} - new_offset;
      old_slot = old_offset + source_position(j, copy_rank, copy_insert);
      lane_we[lane] = ({new_index_q, 2'(lane)} >= new_offset) && (j < new_size);
      if (copy_insert && (j == POSITION_W'(copy_rank))) begin
        lane_source[lane] = SOURCES'(1) << (SOURCES - 1);
      end else if (old_slot[POSITION_W-1:2] == (INDEX_W'(old_index_q) - 1'b1)) begin
        lane_source[lane] = SOURCES'(1) << (RES_LANES + int'(old_slot[1:0]));
      end else begin
        lane_source[lane] = SOURCES'(1) << old_slot[1:0];
      end
    end
  end

  // Read data of the copied level and the window as slots. The selects are
  // one-hot AND-OR trees, which map to far fewer cells than multiplexers.
  node_word_t                             node_rdata;
  logic       [2*RES_LANES-1:0][NH_W-1:0] window_slots;

  always_comb begin
    node_rdata = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      node_rdata = node_rdata | (pipe_upd_node_rdata[level] & {NODE_W{copy_level == 4'(level)}});
    end
    for (int slot = 0; slot < 2 * RES_LANES; slot++) begin
      window_slots[slot] = window_q[slot/RES_LANES][(slot%RES_LANES)*NH_W+:NH_W];
    end
  end

  // Request sequence
  logic load_read;
  logic load_write;

  // Nothing is loaded while a read is more than one clock from its data. A
  // write takes its words from the window, and the window also drives the
  // unused write data of a waiting read, which must stay stable.
  assign load_read  = copy_busy && !req_valid_q && !read_early && read_needed;
  assign load_write = copy_busy && !req_valid_q && !read_early && !read_needed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy   <= 1'b0;
      req_valid_q <= 1'b0;
      req_we_q    <= 1'b0;
      new_index_q <= '0;
      old_index_q <= '0;
      node_read_q <= 1'b0;
      read_age_q  <= '0;
    end else begin
      read_age_q <= (read_age_q << 1) | UPD_READ_CLOCKS'(req_grant && !req_we_q);

      if (copy_start) begin
        copy_busy   <= 1'b1;
        new_index_q <= '0;
        old_index_q <= '0;
        node_read_q <= 1'b0;
      end

      if (load_read || load_write) begin
        req_valid_q <= 1'b1;
        req_we_q    <= load_write;
      end else if (req_grant) begin
        req_valid_q <= 1'b0;
      end

      if (load_read && copy_res) begin
        old_index_q <= old_index_q + 1'b1;
      end
      if (req_grant && !req_we_q) begin
        node_read_q <= 1'b1;
      end
      if (req_grant && req_we_q) begin
        node_read_q <= 1'b0;
        new_index_q <= new_index_q + 1'b1;
        if (new_index_q == write_total - 1'b1) begin
          copy_busy <= 1'b0;
        end
      end
    end
  end

  // Old position of the next node read
  logic [POSITION_W-1:0] read_source;

  assign read_source = source_position(POSITION_W'(new_index_q), copy_rank, copy_insert);

  always_ff @(posedge clk) begin
    if (load_read) begin
      if (copy_res) begin
        req_addr_q <= REQ_AW'(RES_AW'(copy_old_ptr[ALLOC_PTR_W-1:2]) + RES_AW'(old_index_q));
      end else begin
        req_addr_q <= REQ_AW'(NODE_PTR_W'(copy_old_ptr) + NODE_PTR_W'(read_source));
      end
    end
    if (load_write) begin
      if (copy_res) begin
        req_addr_q <= REQ_AW'(RES_AW'(copy_new_ptr[ALLOC_PTR_W-1:2]) + RES_AW'(new_index_q));
      end else begin
        req_addr_q <= REQ_AW'(NODE_PTR_W'(copy_new_ptr) + NODE_PTR_W'(new_index_q));
      end
      lane_we_q    <= lane_we;
      lane_source_q <= lane_source;
    end
    if (rdata_valid) begin
      window_q[0] <= window_q[1];
      window_q[1] <= copy_res ? WORD_W'(pipe_upd_res_rdata) : WORD_W'(node_rdata);
    end
  end

  // Bank requests
  always_comb begin
    copy_node_valid      = req_valid_q && !copy_res;
    copy_node.we         = req_we_q;
    copy_node.addr       = NODE_PTR_W'(req_addr_q);
    copy_node.wdata      = insert_here ? copy_insert_node : node_word_t'(window_q[1][NODE_W-1:0]);

    copy_res_valid       = req_valid_q && copy_res;
    copy_res_acc.lane_we = req_we_q ? lane_we_q : '0;
    copy_res_acc.addr    = RES_AW'(req_addr_q);
    for (int lane = 0; lane < RES_LANES; lane++) begin
      copy_res_acc.wdata[lane] = copy_insert_nh & {NH_W{lane_source_q[lane][SOURCES-1]}};
      for (int slot = 0; slot < 2 * RES_LANES; slot++) begin
        copy_res_acc.wdata[lane] = copy_res_acc.wdata[lane] |
            (window_slots[slot] & {NH_W{lane_source_q[lane][slot]}});
      end
    end
  end

endmodule
