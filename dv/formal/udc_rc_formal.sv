module udc_rc_formal
  import udc_pkg::*;
  import udc_formal_cfg_pkg::*;
#(
    parameter bit Eager = 1'b0  // every request and size at its first legal cycle
) (
    input logic             clk,
    input logic             rst_n,
    input logic             req_go,    // a request when the contract allows one
    input logic             req_flat,
    input logic             size_go,   // a size when its QP is known
    input logic [SizeW-1:0] size_bits
);

  localparam int unsigned IndexW = $clog2(SliceGroups);
  localparam int unsigned CountW = 4;
  localparam int unsigned RingW = 2;
  localparam int unsigned BitsW = RateSumW;  // C(n) and its bounds, up to SB
  localparam int unsigned SettleW = 3;
  localparam int unsigned MaxOpen = 2;  // groups n - 2 and n - 1 at the request of group n
  localparam int unsigned CreditBits = Credit * RateQ;
  localparam int unsigned Smin = midpoint_bits(QpMax);  // every group at QPmax

  typedef logic [BitsW-1:0] bits_t;

  // RESET
  // The trace starts in reset and leaves it after one cycle. Only this start value is relied on.
  logic started_q = 1'b0;
  logic [SettleW-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + SettleW'(1);
    end
  end

  assign settled = (settle_q == SettleW'(CfgSettleCycles));

  // GROUP POSITIONS
  // Each side walks the slice's groups in order, one slice to a frame.
  typedef struct packed {
    logic [IndexW-1:0] index;  // n
    logic [LineW-1:0]  line;
    logic [GroupW-1:0] group;
  } position_t;

  function automatic position_t next_position(input position_t position);
    position_t result;
    result = position;
    if (position.index == IndexW'(SliceGroups - 1)) begin
      result = '0;
    end else if (position.group == GroupW'(Groups - 1)) begin
      result.index = position.index + IndexW'(1);
      result.line  = position.line + LineW'(1);
      result.group = '0;
    end else begin
      result.index = position.index + IndexW'(1);
      result.group = position.group + GroupW'(1);
    end
    return result;
  endfunction

  function automatic udc_gtag_t group_tag(input position_t position);
    udc_gtag_t tag;
    tag              = '0;
    tag.frame_first  = (position.index == '0);
    tag.frame_last   = (position.index == IndexW'(SliceGroups - 1));
    tag.slice_first  = tag.frame_first;
    tag.slice_last   = tag.frame_last;
    tag.line_first   = (position.group == '0);
    tag.line_last    = (position.group == GroupW'(Groups - 1));
    tag.first_line   = (position.line == '0);
    tag.chroma_lines = 2'b11;
    tag.group        = position.group;
    tag.line         = position.line;
    tag.last_pix     = tag.line_last ? 2'(SliceWidth % GroupPix - 1) : 2'(GroupPix - 1);
    return tag;
  endfunction

  // REQUESTS
  logic                                req_valid;
  udc_gtag_t                           req_tag;
  position_t                           req_position_q;
  logic                                req_first_q;
  logic      [    CountW-1:0]          req_count_q;
  logic      [    CountW-1:0]          size_count_q;
  logic      [    CountW-1:0]          answer_count_q;
  logic      [    CountW-1:0]          open_groups;
  logic                                qp_valid;
  logic      [       QpW-1:0]          qp;
  logic                                size_valid;
  udc_gtag_t                           size_tag;
  position_t                           size_position_q;
  logic      [       QpW-1:0]          size_qp;
  logic      [(1<<RingW)-1:0][QpW-1:0] qp_ring_q;
  logic                                stuff_valid;
  logic      [    StuffW-1:0]          stuff;
  logic                                overflow;

  assign open_groups = req_count_q - size_count_q;
  assign req_valid = (req_go || Eager) && settled && !req_first_q &&
      (open_groups <= CountW'(MaxOpen));
  assign req_tag = group_tag(req_position_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_position_q <= '0;
      req_first_q <= 1'b0;
      req_count_q <= '0;
    end else begin
      req_first_q <= req_valid && req_tag.slice_first;
      if (req_valid) begin
        req_position_q <= next_position(req_position_q);
        req_count_q <= req_count_q + CountW'(1);
      end
    end
  end

  // QP ANSWERS
  // Sizes follow in order, each once its QP is out, the earliest in the cycle of the QP.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_count_q <= '0;
      qp_ring_q      <= '0;
    end else if (qp_valid) begin
      answer_count_q <= answer_count_q + CountW'(1);
      qp_ring_q[answer_count_q[RingW-1:0]] <= qp;
    end
  end

  assign size_valid = (size_go || Eager) && ((size_count_q != answer_count_q) || qp_valid);
  assign size_qp = (size_count_q == answer_count_q) ? qp : qp_ring_q[size_count_q[RingW-1:0]];
  assign size_tag = group_tag(size_position_q);

  // The coder returns at least three padded units and at most the midpoint group at its QP.
  always_comb begin
    if (size_valid) begin
      assume (size_bits >= SizeW'(MinGroupBits));
      assume (size_bits <= SizeW'(midpoint_bits(size_qp)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_position_q <= '0;
      size_count_q <= '0;
    end else if (size_valid) begin
      size_position_q <= next_position(size_position_q);
      size_count_q <= size_count_q + CountW'(1);
    end
  end

  // DESIGN
  udc_rc u_rc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            ({formal_cfg(), formal_cfg()}),
      .cfg_sets_load       (2'b11),  // constant sets, copies load every cycle
      .pred_rc_qp_req_valid(req_valid),
      .pred_rc_qp_req_tag  (req_tag),
      .pred_rc_qp_req_flat (req_flat),
      .rc_pred_qp_valid    (qp_valid),
      .rc_pred_qp          (qp),
      .pred_rc_size_valid  (size_valid),
      .pred_rc_size        (size_bits),
      .pred_rc_size_tag    (size_tag),
      .rc_ec_stuff_valid   (stuff_valid),
      .rc_ec_stuff         (stuff),
      .rc_stat_overflow    (overflow)
  );

  // BUFFER BOUNDS FROM THE SPECIFICATION
  // R(n), E(n) and the removal R(n - K) come from the set's constants. The bits of a group are
  // counted once its stuffing is out, a cycle after its size.
  logic  [IndexW-1:0] done_index_q;
  logic  [ SizeW-1:0] done_size_q;
  bits_t              fill_q;  // C(n - 1)
  bits_t              fill_prev;
  bits_t              fill_now;  // C(n)
  bits_t              fill_plain;  // C(n - 1) + S(n)
  bits_t              rate_sum;  // R(n)
  bits_t              removal;  // R(n - K)
  bits_t              room;  // E(n)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_index_q <= '0;
      done_size_q  <= '0;
    end else if (size_valid) begin
      done_index_q <= size_position_q.index;
      done_size_q  <= size_bits;
    end
  end

  assign rate_sum = RateTable[done_index_q];
  assign removal = (done_index_q >= IndexW'(RemovalDelay)) ?
      RateTable[done_index_q - IndexW'(RemovalDelay)] : '0;

  assign room = BitsW'(SliceBits - MuxReserve) -
      BitsW'(Smin) * (BitsW'(SliceGroups - 1) - BitsW'(done_index_q));
  assign fill_prev = (done_index_q == '0) ? '0 : fill_q;
  assign fill_plain = fill_prev + BitsW'(done_size_q);
  assign fill_now = fill_plain + BitsW'(stuff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (stuff_valid) begin
      fill_q <= fill_now;
    end
  end

  // PROPERTIES
  fill_below_rate_p :
  assert property (@(posedge clk)
      !rst_n || !stuff_valid || fill_now <= rate_sum + BitsW'(CreditBits));

  fill_below_room_p :
  assert property (@(posedge clk) !rst_n || !stuff_valid || fill_now <= room);

  fill_above_removal_p :
  assert property (@(posedge clk) !rst_n || !stuff_valid || fill_now >= removal);

  stuff_exact_p :
  assert property (@(posedge clk) !rst_n || !stuff_valid ||
      fill_now == ((fill_plain >= removal) ? fill_plain : removal));

  no_overflow_p :
  assert property (@(posedge clk) !rst_n || !overflow);

  qp_range_p :
  assert property (@(posedge clk) !rst_n || !qp_valid || qp <= QpW'(QpMax));

  // COVERAGE
  slice_end_c :
  cover property (@(posedge clk) rst_n && stuff_valid && done_index_q == IndexW'(SliceGroups - 1));

  stuffed_c :
  cover property (@(posedge clk) rst_n && stuff_valid && stuff != '0);

endmodule
