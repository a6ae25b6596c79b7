// Mahina-LEC top-level testbench

module mh_lec_tb;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;
  import mh_tb_det_tests_pkg::*;
  import mh_tb_nlp_tests_pkg::*;
  import mh_tb_meet_tests_pkg::*;

  parameter integer NUM_CHANNELS = 32;
  parameter integer MAX_TAPS = 1024;
  parameter integer SLOT_FIRST = 64;
  parameter integer SLOT_PITCH = 720;

  logic        clk;
  logic        rst_n;
  logic        frame_strobe;
  logic        s_rin_tvalid;
  logic        s_rin_tready;
  logic [15:0] s_rin_tdata;
  logic [ 5:0] s_rin_tuser;
  logic        s_sin_tvalid;
  logic        s_sin_tready;
  logic [15:0] s_sin_tdata;
  logic [ 5:0] s_sin_tuser;
  logic        m_sout_tvalid;
  logic        m_sout_tready;
  logic [15:0] m_sout_tdata;
  logic [ 5:0] m_sout_tuser;
  logic        m_rout_tvalid;
  logic        m_rout_tready;
  logic [15:0] m_rout_tdata;
  logic [ 5:0] m_rout_tuser;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pready;
  logic        s_apb_pslverr;
  logic        irq;

  mh_lec #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS),
      .SLOT_FIRST(SLOT_FIRST),
      .SLOT_PITCH(SLOT_PITCH)
  ) u_dut (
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

  mh_tb_env env;
  mh_tb_test test;
  string test_name;
  longint unsigned seed;
  bit finished;
  longint tb_cycle;
  bit strobe_prev;
  bit rst_prev;
  bit irq_prev;
  bit irq_expected;
  bit aborted;

  // Clock
  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Print the verdict once and stop
  function automatic void finish_test();
    if (finished) return;
    finished = 1'b1;
    if (env.log.errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s", test_name, env.log.first_error);
      $fatal(1, "%0d errors", env.log.errors);
    end
  endfunction

  // Test selection
  initial begin
    finished = 1'b0;
    tb_cycle = 0;
    strobe_prev = 1'b0;
    rst_prev = 1'b0;
    irq_prev = 1'b0;
    irq_expected = 1'b0;
    aborted = 1'b0;
    rst_n = 1'b0;
    frame_strobe = 1'b0;
    s_rin_tvalid = 1'b0;
    s_rin_tdata = '0;
    s_rin_tuser = '0;
    s_sin_tvalid = 1'b0;
    s_sin_tdata = '0;
    s_sin_tuser = '0;
    m_sout_tready = 1'b0;
    m_rout_tready = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env  = new(NUM_CHANNELS, MAX_TAPS, SLOT_FIRST, SLOT_PITCH, seed);
    test = mh_tb_create_test(test_name);
    if (test == null) test = mh_tb_det_create_test(test_name);
    if (test == null) test = mh_tb_create_nlp_test(test_name);
    if (test == null) test = mh_tb_create_meet_test(test_name);
    if (test == null) begin
      env.log.fatal($sformatf("unknown test '%s' (give +TEST=<name>)", test_name));
      finish_test();
    end else begin
      $display(
          "TEST %s starting: seed %0d, NUM_CHANNELS %0d, MAX_TAPS %0d, SLOT_FIRST %0d, SLOT_PITCH %0d",
          test_name, seed, NUM_CHANNELS, MAX_TAPS, SLOT_FIRST, SLOT_PITCH);
      test.env  = env;
      test.seed = seed;
      test.configure();
      test.run();
      test.finish();
      finish_test();
    end
  end

  // Cycles without port activity or a scheduled event skip the models, because the
  // testbench would otherwise cost several times the design. The condition still checks
  // every port rule in every cycle. Ports and drives live in the environment so that the
  // idle path sets up no temporaries.
  always @(posedge clk) begin
    if (env != null && !finished && (tb_cycle >= env.next_call || !rst_n || frame_strobe ||
        strobe_prev || s_rin_tvalid || s_sin_tvalid || m_sout_tvalid || m_rout_tvalid ||
        s_apb_psel || irq != irq_prev || irq != irq_expected || s_rin_tready != rst_n ||
        s_sin_tready != rst_n)) begin
      env.ports.rst_n = rst_n;
      env.ports.rst_prev = rst_prev;
      env.ports.frame_strobe = frame_strobe;
      env.ports.strobe_prev = strobe_prev;
      env.ports.in_valid[Rin] = s_rin_tvalid;
      env.ports.in_ready[Rin] = s_rin_tready;
      env.ports.in_data[Rin] = s_rin_tdata;
      env.ports.in_user[Rin] = s_rin_tuser;
      env.ports.in_valid[Sin] = s_sin_tvalid;
      env.ports.in_ready[Sin] = s_sin_tready;
      env.ports.in_data[Sin] = s_sin_tdata;
      env.ports.in_user[Sin] = s_sin_tuser;
      env.ports.out_valid[Sout] = m_sout_tvalid;
      env.ports.out_ready[Sout] = m_sout_tready;
      env.ports.out_data[Sout] = m_sout_tdata;
      env.ports.out_user[Sout] = m_sout_tuser;
      env.ports.out_valid[Rout] = m_rout_tvalid;
      env.ports.out_ready[Rout] = m_rout_tready;
      env.ports.out_data[Rout] = m_rout_tdata;
      env.ports.out_user[Rout] = m_rout_tuser;
      env.ports.psel = s_apb_psel;
      env.ports.penable = s_apb_penable;
      env.ports.pwrite = s_apb_pwrite;
      env.ports.paddr = s_apb_paddr;
      env.ports.pwdata = s_apb_pwdata;
      env.ports.prdata = s_apb_prdata;
      env.ports.pready = s_apb_pready;
      env.ports.pslverr = s_apb_pslverr;
      env.ports.irq = irq;

      env.tick(tb_cycle);

      rst_n <= env.drive.rst_n;
      frame_strobe <= env.drive.frame_strobe;
      s_rin_tvalid <= env.drive.in_valid[Rin];
      s_rin_tdata <= env.drive.in_data[Rin];
      s_rin_tuser <= env.drive.in_user[Rin];
      s_sin_tvalid <= env.drive.in_valid[Sin];
      s_sin_tdata <= env.drive.in_data[Sin];
      s_sin_tuser <= env.drive.in_user[Sin];
      m_sout_tready <= env.drive.out_ready[Sout];
      m_rout_tready <= env.drive.out_ready[Rout];
      s_apb_psel <= env.drive.psel;
      s_apb_penable <= env.drive.penable;
      s_apb_pwrite <= env.drive.pwrite;
      s_apb_paddr <= env.drive.paddr;
      s_apb_pwdata <= env.drive.pwdata;
      irq_expected = env.irq_expected;
      if (env.log.abort) aborted = 1'b1;
    end
    strobe_prev = frame_strobe;
    rst_prev = rst_n;
    irq_prev = irq;
    tb_cycle = tb_cycle + 1;
  end

  // Stop on too many errors or the watchdog, whatever the test is waiting for
  initial begin
    wait (aborted);
    finish_test();
  end

endmodule
