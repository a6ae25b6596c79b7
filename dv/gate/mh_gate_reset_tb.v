// Gate-level reset from unknown state

`timescale 1ns / 1ps

module mh_gate_reset_tb;

  parameter integer NUM_CHANNELS = 2;
  parameter integer MAX_TAPS = 8;
  parameter integer RESET_CYCLES = 1;
  parameter integer CHECK_CYCLES = 200;

  localparam [11:0] IdAddr = 12'h000;
  localparam [11:0] ConfigAddr = 12'h004;
  localparam [11:0] IrqEnableAddr = 12'h010;
  localparam [31:0] IdValue = 32'h4D48_4C43;
  localparam [31:0] IrqEnableMask = 32'h0000_07FF;

  reg clk;
  reg rst_n;
  reg frame_strobe;
  reg s_rin_tvalid;
  wire s_rin_tready;
  reg [15:0] s_rin_tdata;
  reg [5:0] s_rin_tuser;
  reg s_sin_tvalid;
  wire s_sin_tready;
  reg [15:0] s_sin_tdata;
  reg [5:0] s_sin_tuser;
  wire m_sout_tvalid;
  reg m_sout_tready;
  wire [15:0] m_sout_tdata;
  wire [5:0] m_sout_tuser;
  wire m_rout_tvalid;
  reg m_rout_tready;
  wire [15:0] m_rout_tdata;
  wire [5:0] m_rout_tuser;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [11:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  integer errors;
  integer cycle;
  reg [31:0] config_value;

  mh_lec u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .frame_strobe(frame_strobe),
      .s_rin_tvalid(s_rin_tvalid),
      .s_rin_tready(s_rin_tready),
      .s_rin_tdata(s_rin_tdata),
      .s_rin_tuser(s_rin_tuser),
      .s_sin_tvalid(s_sin_tvalid),
      .s_sin_tready(s_sin_tready),
      .s_sin_tdata(s_sin_tdata),
      .s_sin_tuser(s_sin_tuser),
      .m_sout_tvalid(m_sout_tvalid),
      .m_sout_tready(m_sout_tready),
      .m_sout_tdata(m_sout_tdata),
      .m_sout_tuser(m_sout_tuser),
      .m_rout_tvalid(m_rout_tvalid),
      .m_rout_tready(m_rout_tready),
      .m_rout_tdata(m_rout_tdata),
      .m_rout_tuser(m_rout_tuser),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check one control output for unknown bits
  task check_known;
    input [8*16-1:0] name;
    input value;
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        $display("FAILED: cycle %0d: %0s is %b", cycle, name, value);
        errors = errors + 1;
      end
    end
  endtask

  task check_controls;
    begin
      check_known("s_rin_tready", s_rin_tready);
      check_known("s_sin_tready", s_sin_tready);
      check_known("m_sout_tvalid", m_sout_tvalid);
      check_known("m_rout_tvalid", m_rout_tvalid);
      check_known("s_apb_pready", s_apb_pready);
      check_known("s_apb_pslverr", s_apb_pslverr);
      check_known("irq", irq);
    end
  endtask

  // Compare one value against its expected value
  task check_equal;
    input [8*32-1:0] name;
    input [31:0] value;
    input [31:0] expected;
    begin
      if (value !== expected) begin
        $display("FAILED: cycle %0d: %0s is %h, expected %h", cycle, name, value, expected);
        errors = errors + 1;
      end
    end
  endtask

  // Idle every input, with unknown data where no valid qualifies it
  task idle_inputs;
    begin
      frame_strobe = 1'b0;
      s_rin_tvalid = 1'b0;
      s_rin_tdata = 16'hxxxx;
      s_rin_tuser = 6'bxxxxxx;
      s_sin_tvalid = 1'b0;
      s_sin_tdata = 16'hxxxx;
      s_sin_tuser = 6'bxxxxxx;
      m_sout_tready = 1'b1;
      m_rout_tready = 1'b1;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'bx;
      s_apb_paddr = 12'hxxx;
      s_apb_pwdata = 32'hxxxx_xxxx;
    end
  endtask

  task apb_setup;
    input write;
    input [11:0] address;
    input [31:0] data;
    begin
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = write;
      s_apb_paddr = address;
      s_apb_pwdata = write ? data : 32'hxxxx_xxxx;
    end
  endtask

  // Advance to the middle of the next cycle, checking the controls of this one
  task next_cycle;
    begin
      @(negedge clk);
      check_controls;
      @(posedge clk);
      #1;
      cycle = cycle + 1;
    end
  endtask

  // Finish an access phase in the current cycle and return the read data
  task apb_access;
    input [8*24-1:0] name;
    output [31:0] rdata;
    begin
      s_apb_penable = 1'b1;
      @(negedge clk);
      check_controls;
      check_equal({name, " pready"}, {31'd0, s_apb_pready}, 32'd1);
      check_equal({name, " pslverr"}, {31'd0, s_apb_pslverr}, 32'd0);
      rdata = s_apb_prdata;
      @(posedge clk);
      #1;
      cycle = cycle + 1;
      idle_inputs;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    config_value = 0;

    // Hold reset from the first edge, with the ID read set up in the last reset cycle
    $display("reset: rst_n low for %0d cycles from unknown state", RESET_CYCLES);
    rst_n = 1'b0;
    idle_inputs;
    if (RESET_CYCLES == 1) begin
      apb_setup(1'b0, IdAddr, 32'd0);
    end
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_equal("gated outputs in reset", {26'd0, s_rin_tready, s_sin_tready, m_sout_tvalid,
                                             m_rout_tvalid, s_apb_pready, irq}, 32'd0);
      @(posedge clk);
      #1;
      cycle = cycle + 1;
      if (cycle == RESET_CYCLES - 1) begin
        apb_setup(1'b0, IdAddr, 32'd0);
      end
    end

    // Offer a beat on both inputs and finish the ID read in the first cycle
    $display("reset: released in cycle %0d", cycle);
    rst_n = 1'b1;
    s_rin_tvalid = 1'b1;
    s_rin_tdata = 16'h1234;
    s_rin_tuser = 6'd0;
    s_sin_tvalid = 1'b1;
    s_sin_tdata = 16'h0567;
    s_sin_tuser = 6'd0;
    s_apb_penable = 1'b1;
    @(negedge clk);
    check_controls;
    check_equal("s_rin_tready", {31'd0, s_rin_tready}, 32'd1);
    check_equal("s_sin_tready", {31'd0, s_sin_tready}, 32'd1);
    check_equal("m_sout_tvalid", {31'd0, m_sout_tvalid}, 32'd0);
    check_equal("m_rout_tvalid", {31'd0, m_rout_tvalid}, 32'd0);
    check_equal("irq", {31'd0, irq}, 32'd0);
    check_equal("ID read pready", {31'd0, s_apb_pready}, 32'd1);
    check_equal("ID read pslverr", {31'd0, s_apb_pslverr}, 32'd0);
    check_equal("ID", s_apb_prdata, IdValue);
    $display("reset: first cycle checked, ID read %h", s_apb_prdata);
    @(posedge clk);
    #1;
    cycle = cycle + 1;
    idle_inputs;

    // Read CONFIG and write and read back IRQ_ENABLE
    apb_setup(1'b0, ConfigAddr, 32'd0);
    next_cycle;
    apb_access("CONFIG read", config_value);
    check_equal("CONFIG", config_value, NUM_CHANNELS | ($clog2(MAX_TAPS) << 8));

    apb_setup(1'b1, IrqEnableAddr, 32'hFFFF_FFFF);
    next_cycle;
    apb_access("IRQ_ENABLE write", config_value);

    apb_setup(1'b0, IrqEnableAddr, 32'd0);
    next_cycle;
    apb_access("IRQ_ENABLE read", config_value);
    check_equal("IRQ_ENABLE", config_value, IrqEnableMask);
    $display("reset: register accesses checked");

    // Keep the controls known while idle
    repeat (CHECK_CYCLES) begin
      next_cycle;
    end

    $display("reset: %0d cycles after reset checked, %0d errors", cycle - RESET_CYCLES, errors);
    if (errors == 0) begin
      $display("TEST gate_reset PASSED");
    end else begin
      $display("TEST gate_reset FAILED");
    end
    $finish;
  end

endmodule
