// Lookup request driver and result backpressure
// Tag arguments are int so that -1 can mean automatic
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off BLKSEQ */
module brl_tb_lookup_bfm
  import brl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic         req_valid,
    input  logic         req_ready,
    output logic [ 11:0] req_vrf,
    output logic         req_fam,
    output logic [127:0] req_dst,
    output logic [127:0] req_src,
    output logic [ 15:0] req_sport,
    output logic [ 15:0] req_dport,
    output logic [  7:0] req_proto,
    output logic [  5:0] req_dscp,
    output logic [ 15:0] req_tag,

    output logic res_ready
);

  int load_percent;
  int res_ready_percent;
  bit [15:0] next_tag;

  initial begin
    req_valid = 1'b0;
    req_vrf = '0;
    req_fam = 1'b0;
    req_dst = '0;
    req_src = '0;
    req_sport = '0;
    req_dport = '0;
    req_proto = '0;
    req_dscp = '0;
    req_tag = '0;
    res_ready = 1'b0;
    load_percent = 100;
    res_ready_percent = 100;
    next_tag = '0;
  end

  always @(posedge clk) res_ready <= ($urandom_range(99) < res_ready_percent);

  // Request queue
  // Requests are taken at the rising edge and driven at the falling edge, so a request that a
  // test posts in the same step as an acceptance still goes out on the next clock.
  typedef struct packed {
    acl_key_t  key;
    bit [15:0] tag;
  } request_t;

  request_t pending[$];
  int posted;
  int served;
  int accepted;
  bit taken;

  initial begin
    posted = 0;
    served = 0;
    accepted = 0;
    taken = 1'b0;
  end

  // Returns the ticket that served reaches once the request has been accepted or dropped
  function automatic int post(input acl_key_t key, input int tag = -1);
    request_t request;
    request.key = key;
    // Automatic tags keep bit 15 clear, because a directed check finds its own result by a tag
    // with bit 15 set and would take a background result that wrapped onto the same tag.
    if (tag < 0) begin
      next_tag = {1'b0, 15'(next_tag + 16'd1)};
      request.tag = next_tag;
    end else begin
      request.tag = 16'(tag);
    end
    pending.push_back(request);
    posted++;
    return posted;
  endfunction

  // A reset drops the request on the bus, as the port accepts nothing in reset
  always @(posedge clk) begin
    if (req_valid && (req_ready || !rst_n)) begin
      void'(pending.pop_front());
      served++;
      if (rst_n) accepted++;
      taken = 1'b1;
    end
  end

  // Idle clocks between requests keep the offered load near load_percent
  always @(negedge clk) begin
    if (!req_valid || taken) begin
      taken = 1'b0;
      if (pending.size() != 0 && $urandom_range(99) < load_percent) begin
        req_valid <= 1'b1;
        req_vrf   <= pending[0].key.vrf;
        req_fam   <= pending[0].key.fam;
        req_dst   <= pending[0].key.dst;
        req_src   <= pending[0].key.src;
        req_sport <= pending[0].key.sport;
        req_dport <= pending[0].key.dport;
        req_proto <= pending[0].key.proto;
        req_dscp  <= pending[0].key.dscp;
        req_tag   <= pending[0].tag;
      end else begin
        req_valid <= 1'b0;
      end
    end
  end

endmodule
