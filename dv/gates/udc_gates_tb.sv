// Gate-level testbench of the synthesized udc_top, replaying a stimulus file from the model.
`timescale 1ns / 1ps

module udc_gates_tb;

  localparam int InBeatW = 144;
  localparam int OutDataW = 64;
  localparam int OutBytes = 8;
  localparam time Period = 10ns;
  localparam int ResetCycles = 8;
  localparam int PollLimit = 4000;  // status reads
  localparam int WaitLimit = 20000;  // cycles without progress
  localparam int TailCycles = 50;
  localparam int MaxBeats = 65536;
  localparam int MaxMessages = 20;
  localparam int ProgressCycles = 100;
  localparam int FreeWords = 7;  // 32-bit draws for the free inputs of one cycle
  localparam int FreeSeed = 32'h0dce_0051;

  logic                clk;
  logic                rst_n;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [        11:0] paddr;
  logic [        31:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                s_axis_tvalid;
  logic                s_axis_tready;
  logic [ InBeatW-1:0] s_axis_tdata;
  logic                s_axis_tuser;
  logic                s_axis_tlast;
  logic                m_axis_tvalid;
  logic                m_axis_tready;
  logic [OutDataW-1:0] m_axis_tdata;
  logic [OutBytes-1:0] m_axis_tkeep;
  logic                m_axis_tlast;
  logic                m_axis_tuser;
  logic                irq;

  udc_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
  );

  // EXPECTED BEATS
  logic [OutDataW-1:0] expect_data  [MaxBeats];
  logic [OutBytes-1:0] expect_keep  [MaxBeats];
  logic                expect_last  [MaxBeats];
  logic                expect_user  [MaxBeats];
  int                  expect_count;
  int                  out_count;
  int                  errors;
  int                  cycle;
  logic                checking;
  int                  free_seed;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxMessages) begin
      $display("gates: cycle %0d: %s", cycle, message);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Not $isunknown, which Icarus evaluates wrongly on some expressions.
  function automatic logic known(logic value);
    return value === 1'b0 || value === 1'b1;
  endfunction

  // MONITOR
  // Outputs are sampled at the falling edge, where the zero-delay netlist has settled.
  always @(negedge clk) begin
    if (checking) begin
      if (!known(s_axis_tready)) fail("s_axis_tready is X or Z");
      if (!known(m_axis_tvalid)) fail("m_axis_tvalid is X or Z");
      if (!known(m_axis_tlast)) fail("m_axis_tlast is X or Z");
      if (!known(m_axis_tuser)) fail("m_axis_tuser is X or Z");
      if (!known(pready)) fail("pready is X or Z");
      if (!known(pslverr)) fail("pslverr is X or Z");
      if (!known(irq)) fail("irq is X or Z");
      if (irq === 1'b1) fail("irq raised by an enabled error event");
    end

    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (out_count >= expect_count) begin
        fail($sformatf("output beat %0d beyond the %0d expected", out_count, expect_count));
      end else if (!beat_matches(out_count)) begin
        fail($sformatf(
             "output beat %0d: data %h keep %h last %b user %b, model %h %h %b %b",
             out_count,
             m_axis_tdata,
             m_axis_tkeep,
             m_axis_tlast,
             m_axis_tuser,
             expect_data[out_count],
             expect_keep[out_count],
             expect_last[out_count],
             expect_user[out_count]
             ));
      end
      out_count++;
    end
  end

  // The log is flushed, so that a run stopped by its time-out still shows how far it got.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % ProgressCycles == 0) begin
      $display("gates: cycle %0d, %0d of %0d output beats, %0d errors", cycle, out_count,
               expect_count, errors);
      $fflush();
    end
  end

  // Bytes outside tkeep are not compared.
  function automatic logic beat_matches(int index);
    logic [OutDataW-1:0] mask;
    for (int byte_index = 0; byte_index < OutBytes; byte_index++) begin
      mask[8*byte_index+:8] = {8{expect_keep[index][byte_index]}};
    end
    return (m_axis_tdata & mask) === (expect_data[index] & mask) &&
        m_axis_tkeep === expect_keep[index] && m_axis_tlast === expect_last[index] &&
        m_axis_tuser === expect_user[index];
  endfunction

  // DRIVERS
  // Inputs change one time unit after the rising edge. The inputs that the interface leaves
  // free (the stream's data while tvalid is low, the APB signals outside an access and pwdata
  // in a read) take two-state values drawn afresh every cycle from a fixed seed, so that an
  // output that depended on them would differ from the model.
  task automatic free_inputs();
    logic [32*FreeWords-1:0] draw;
    for (int word = 0; word < FreeWords; word++) begin
      draw[32*word+:32] = $random(free_seed);
    end
    if (s_axis_tvalid !== 1'b1) begin
      s_axis_tdata = draw[InBeatW-1:0];
      s_axis_tuser = draw[InBeatW];
      s_axis_tlast = draw[InBeatW+1];
    end
    if (psel !== 1'b1) begin
      pwrite = draw[InBeatW+2];
      paddr  = draw[InBeatW+3+:12];
      pstrb  = draw[InBeatW+15+:4];
      pprot  = draw[InBeatW+19+:3];
    end
    if (psel !== 1'b1 || pwrite !== 1'b1) begin
      pwdata = draw[InBeatW+22+:32];
    end
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
    free_inputs();
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] read_data);
    int   waits;
    logic done;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hf : 4'h0;
    pprot   = 3'b000;
    free_inputs();
    next_cycle();
    penable = 1'b1;
    waits   = 0;
    do begin
      @(negedge clk);
      done      = pready === 1'b1;
      read_data = prdata;
      if (done && pslverr !== 1'b0) fail($sformatf("pslverr on an access to %h", addr));
      next_cycle();
      waits++;
    end while (!done && waits < WaitLimit);
    if (!done) fail($sformatf("no pready on an access to %h", addr));
    psel    = 1'b0;
    penable = 1'b0;
    free_inputs();
  endtask

  task automatic send_beat(input logic [InBeatW-1:0] data, input logic user, input logic last);
    int   waits;
    logic taken;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tuser  = user;
    s_axis_tlast  = last;
    waits         = 0;
    do begin
      @(negedge clk);
      taken = s_axis_tready === 1'b1;
      next_cycle();
      waits++;
    end while (!taken && waits < WaitLimit);
    if (!taken) fail("input beat not taken");
    s_axis_tvalid = 1'b0;
    free_inputs();
  endtask

  // STIMULUS
  initial begin
    string stimulus_file;
    string expected_file;
    int file;
    int fields;
    logic [7:0] op;  // Icarus mishandles a case on a string
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] read_data;
    logic [InBeatW-1:0] beat;
    logic user;
    logic last;
    int polls;
    int idle;
    int want;

    errors = 0;
    cycle = 0;
    out_count = 0;
    expect_count = 0;
    checking = 1'b0;
    free_seed = FreeSeed;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    s_axis_tvalid = 1'b0;
    free_inputs();
    m_axis_tready = 1'b0;

    if (!$value$plusargs(
            "stimulus=%s", stimulus_file
        ) || !$value$plusargs(
            "expected=%s", expected_file
        )) begin
      $display("GATES FAIL: +stimulus= and +expected= are required");
      $finish;
    end

    file = $fopen(expected_file, "r");
    if (file == 0) begin
      $display("GATES FAIL: cannot read %s", expected_file);
      $finish;
    end
    while (expect_count < MaxBeats && $fscanf(
        file,
        "%h %h %b %b\n",
        expect_data[expect_count],
        expect_keep[expect_count],
        expect_last[expect_count],
        expect_user[expect_count]
    ) == 4) begin
      expect_count++;
    end
    $fclose(file);
    if (expect_count == 0) begin
      $display("GATES FAIL: no expected beats in %s", expected_file);
      $finish;
    end

    // RESET FROM X
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    m_axis_tready = 1'b1;
    checking = 1'b1;
    $display("gates: reset released at cycle %0d, control outputs checked from here", cycle);
    repeat (4) next_cycle();
    if (errors == 0) begin
      $display("gates: every control output known after reset, cycle %0d", cycle);
    end else begin
      $display("gates: %0d errors after reset, cycle %0d", errors, cycle);
    end

    // REGISTERS AND FRAME
    file = $fopen(stimulus_file, "r");
    if (file == 0) begin
      $display("GATES FAIL: cannot read %s", stimulus_file);
      $finish;
    end
    while ($fscanf(
        file, " %c", op
    ) == 1) begin
      case (op)
        "w": begin
          want   = 2;
          fields = $fscanf(file, "%h %h\n", addr, data);
          apb(1'b1, addr, data, read_data);
        end
        "r", "p": begin
          want   = 3;
          fields = $fscanf(file, "%h %h %h\n", addr, mask, data);
          polls  = 0;
          do begin
            apb(1'b0, addr, 32'h0, read_data);
            polls++;
          end while (op == "p" && (read_data & mask) !== data && polls < PollLimit);
          if ((read_data & mask) !== data) begin
            fail($sformatf(
                 "register %h reads %h, model %h under mask %h", addr, read_data, data, mask));
          end
          if (op == "p")
            $display(
                "gates: register %h as expected after %0d reads, cycle %0d", addr, polls, cycle
            );
        end
        "b": begin
          want   = 3;
          fields = $fscanf(file, "%h %b %b\n", beat, user, last);
          if (user) $display("gates: first input beat at cycle %0d", cycle);
          send_beat(beat, user, last);
        end
        default: begin
          want   = 0;
          fields = 0;
          fail($sformatf("unknown stimulus line %s", op));
        end
      endcase
      if (fields != want) fail($sformatf("stimulus line %s has %0d fields", op, fields));
    end
    $fclose(file);
    $display("gates: last input beat taken at cycle %0d", cycle);

    // OUTPUT
    idle = 0;
    while (out_count < expect_count && idle < WaitLimit) begin
      int seen;
      seen = out_count;
      next_cycle();
      idle = out_count == seen ? idle + 1 : 0;
    end
    if (out_count < expect_count)
      fail($sformatf("%0d of %0d output beats seen", out_count, expect_count));
    $display("gates: %0d output beats by cycle %0d", out_count, cycle);
    repeat (TailCycles) next_cycle();

    if (errors == 0) begin
      $display("GATES PASS: %0d output beats match the model, control outputs known for %0d cycles",
               out_count, cycle - ResetCycles);
    end else begin
      $display("GATES FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
