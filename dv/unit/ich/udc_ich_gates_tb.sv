// Gate-level testbench of the index colour history, which checks that no candidate goes unknown.
module udc_ich_gates_tb;
  import udc_pkg::*;

  localparam int unsigned PixBits = GroupPix * NumComp * SampleW;
  localparam int unsigned AboveBits = AboveWindow * NumComp * SampleW;
  localparam int unsigned TagBits = $bits(udc_gtag_t);
  localparam int unsigned QpArrival = 1 + RcQpLatency;
  localparam int unsigned RecArrival = PredEntryLatency + 3;
  localparam int unsigned Slices = 2;
  localparam int unsigned Lines = 4;
  localparam int unsigned Groups = 6;
  localparam int unsigned Cycles = 512;

  logic                          clk = 1'b0;
  logic                          rst_n;
  udc_cfg_sets_t                 cfg_sets;
  logic          [          1:0] cfg_sets_load = 2'b00;
  logic                          group_valid = 1'b0;
  udc_sgroup_t                   group;
  logic                          above_valid = 1'b0;
  logic          [AboveBits-1:0] above;
  logic                          qp_valid = 1'b0;
  logic          [      QpW-1:0] qp;
  logic                          rec_valid = 1'b0;
  logic          [  TagBits-1:0] rec_tag;
  logic          [  PixBits-1:0] rec_pix;
  logic                          cand_valid;
  udc_ich_cand_t                 cand;

  udc_ich u_ich (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sets            (cfg_sets),
      .cfg_sets_load       (cfg_sets_load),
      .ife_ich_group_valid (group_valid),
      .ife_ich_group       (group),
      .lbuf_ich_above_valid(above_valid),
      .lbuf_ich_above      (above),
      .rc_ich_qp_valid     (qp_valid),
      .rc_ich_qp           (qp),
      .pred_ich_rec_valid  (rec_valid),
      .pred_ich_rec_tag    (rec_tag),
      .pred_ich_rec_pix    (rec_pix),
      .ich_pred_cand_valid (cand_valid),
      .ich_pred_cand       (cand)
  );

  always #5 clk = !clk;

  int cycle = 0;
  int errors = 0;
  int first_error = -1;
  int candidates = 0;
  int hits = 0;
  int no_reset = 0;

  always @(posedge clk) cycle++;

  // Icarus answers $isunknown wrongly on these vectors, so the reduction is compared.
  function automatic bit unknown(input logic [1023:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic report(input string what);
    if (errors < 12) $display("ich gates: cycle %0d, unknown %s", cycle, what);
    if (first_error < 0) first_error = cycle;
    errors++;
  endtask

  // CHECKS
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (unknown(cand_valid)) report("candidate valid");
      if (cand_valid === 1'b1) begin
        candidates++;
        if (unknown(cand.hit)) report("hit");
        if (cand.hit === 1'b1) begin
          hits++;
          if (unknown(cand.index)) report("index");
          if (unknown(cand.colour)) report("colour");
        end
      end
    end
  end

  // INPUTS THAT FOLLOW A GROUP
  // Each input is unknown while its valid is low, as an unwritten register would leave it.
  logic [TagBits-1:0] sent_tag  [Cycles];
  logic [PixBits-1:0] sent_pix  [Cycles];
  bit                 sent_valid[Cycles];

  always @(posedge clk) begin
    #1;
    above_valid = 1'b0;
    above       = 'x;
    qp_valid    = 1'b0;
    qp          = 'x;
    rec_valid   = 1'b0;
    rec_tag     = 'x;
    rec_pix     = 'x;
    if (cycle >= LbufLatency && sent_valid[cycle-LbufLatency]) begin
      above_valid = 1'b1;
      for (int d = 0; d < AboveWindow * NumComp; d++) begin
        above[d*SampleW+:SampleW] = SampleW'((cycle * 7 + d * 3) % 64);
      end
    end
    if (cycle >= QpArrival && sent_valid[cycle-QpArrival]) begin
      qp_valid = 1'b1;
      qp       = QpW'(4 + cycle % 5);
    end
    if (cycle >= RecArrival && sent_valid[cycle-RecArrival]) begin
      rec_valid = 1'b1;
      rec_tag   = sent_tag[cycle-RecArrival];
      rec_pix   = sent_pix[cycle-RecArrival];
    end
  end

  // Colours come from five values, so that groups hit the history.
  task automatic send(input int line, input int k, input int last_pix);
    logic [PixBits-1:0] pix;
    group                 = '0;
    group.tag.slice_first = (line == 0) && (k == 0);
    group.tag.first_line  = (line == 0);
    group.tag.line_first  = (k == 0);
    group.tag.line_last   = (k == Groups - 1);
    group.tag.group       = GroupW'(k);
    group.tag.line        = LineW'(line);
    group.tag.last_pix    = 2'(last_pix);
    for (int j = 0; j < GroupPix; j++) begin
      for (int c = 0; c < NumComp; c++) begin
        pix[(j*NumComp+c)*SampleW+:SampleW] = SampleW'(((k + j + line) % 5) * 40 + c);
      end
    end
    group.pix         = pix;
    group_valid       = 1'b1;
    sent_tag[cycle]   = group.tag;
    sent_pix[cycle]   = pix;
    sent_valid[cycle] = 1'b1;
    @(posedge clk);
    #2;
    group_valid = 1'b0;
    group       = 'x;
    repeat (last_pix) @(posedge clk);
    #2;
  endtask

  // STIMULUS
  // The control run skips the reset, and its candidates must go unknown.
  initial begin
    if (!$value$plusargs("no_reset=%d", no_reset)) no_reset = 0;
    for (int t = 0; t < Cycles; t++) sent_valid[t] = 1'b0;
    cfg_sets           = '0;
    cfg_sets[0].ich_en = 1'b1;
    cfg_sets[0].chroma = Chroma444;
    cfg_sets[1]        = cfg_sets[0];
    group              = 'x;
    #1 rst_n = no_reset ? 1'b1 : 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    cfg_sets_load = 2'b11;
    @(posedge clk);
    #2 cfg_sets_load = 2'b00;
    repeat (4) @(posedge clk);
    #2;

    // the short last group of a line is followed two cycles later
    for (int slice = 0; slice < Slices; slice++) begin
      for (int line = 0; line < Lines; line++) begin
        for (int k = 0; k < Groups; k++) begin
          send(line, k, (k == Groups - 1) ? 0 : GroupPix - 1);
        end
        repeat (2) @(posedge clk);
        #2;
      end
    end
    repeat (12) @(posedge clk);

    $display("ich gates: %0d candidates, %0d hits, %0d unknown values, first at cycle %0d",
             candidates, hits, errors, first_error);
    $finish;
  end

endmodule
