module tb;

  import mnc_pkg::*;
  import mnc_model_pkg::*;
  import mnc_tb_pkg::*;

`ifdef MNC_TB_CODEC
  localparam mnc_cfg_t Cfg = MncCfgCodec;
`elsif MNC_TB_ZMAX96
  localparam mnc_cfg_t Cfg = MncCfgZMax96;
`else
  localparam mnc_cfg_t Cfg = MncCfgDefault;
`endif
  localparam int unsigned MaxMismatches = 10;

  logic             clk;
  logic             rst_n;
  mnc_axi_req_t     axi_req;
  mnc_axi_resp_t    axi_resp;
  logic             irq;

  longint unsigned  cycle;
  longint unsigned  max_cycles;
  longint unsigned  reset_release_cycle;
  string            test_name;
  string            run_name;
  string            sched_path;
  bit               cover_bins_test;

  mnc_tb_scoreboard sb;
  mnc_tb_host       host;

  mnc_tb_apb_if apb_if (.clk_i(clk));

  assign apb_if.rst_n = rst_n;
  assign apb_if.irq   = irq;
  assign apb_if.cycle = cycle;

  mnc_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .apb_req_i (apb_if.req),
      .apb_resp_o(apb_if.resp),
      .axi_req_o (axi_req),
      .axi_resp_i(axi_resp),
      .irq_o     (irq)
  );

  mnc_tb_axi_mem u_mem (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .axi_req_i (axi_req),
      .axi_resp_o(axi_resp)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
    end
  end

  // nothing is accepted or driven until the synchronized release, two edges after rst_n rises
  bit reset_seen;

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge clk) begin
    if (reset_seen && (!rst_n || cycle < reset_release_cycle + 2)) begin
      if (apb_if.resp.pready === 1'b1)
        sb.fail($sformatf("PREADY high in reset at cycle %0d", cycle));
      if (axi_req.ar_valid === 1'b1 || axi_req.aw_valid === 1'b1 || axi_req.w_valid === 1'b1 ||
          axi_req.r_ready === 1'b1 || axi_req.b_ready === 1'b1) begin
        sb.fail($sformatf("AXI VALID or READY high in reset at cycle %0d", cycle));
      end
    end
  end

  always @(posedge rst_n) reset_release_cycle = cycle;

  // AXI side-channel fields, AxCACHE expected zero unless +axi_cache=N names another value
  int unsigned axi_cache;
  int unsigned side_errors;

  initial begin
    axi_cache   = 0;
    side_errors = 0;
    void'($value$plusargs("axi_cache=%d", axi_cache));
  end

  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid === 1'b1 &&
        (axi_req.ar.lock != 0 || axi_req.ar.cache != 4'(axi_cache) || axi_req.ar.prot != 0 ||
         axi_req.ar.qos != 0 || axi_req.ar.id > 7)) begin
      side_errors++;
      if (side_errors == 1) begin
        sb.fail($sformatf(
                "AR id %0d lock %0d cache %0d prot %0d qos %0d, expected id below 8 and cache %0d",
                axi_req.ar.id,
                axi_req.ar.lock,
                axi_req.ar.cache,
                axi_req.ar.prot,
                axi_req.ar.qos,
                axi_cache
                ));
      end
    end
    if (rst_n && axi_req.aw_valid === 1'b1 &&
        (axi_req.aw.lock != 0 || axi_req.aw.cache != 4'(axi_cache) || axi_req.aw.prot != 0 ||
         axi_req.aw.qos != 0)) begin
      side_errors++;
      if (side_errors == 1) begin
        sb.fail($sformatf(
                "AW lock %0d cache %0d prot %0d qos %0d, expected cache %0d",
                axi_req.aw.lock,
                axi_req.aw.cache,
                axi_req.aw.prot,
                axi_req.aw.qos,
                axi_cache
                ));
      end
    end
  end

  // HARQ write-back commands, counted to find out whether the build has write-back
  int unsigned wb_cmd_count;

  initial wb_cmd_count = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.wb_cmd_valid === 1'b1 && u_dut.wb_cmd_ready === 1'b1) wb_cmd_count++;
  end

  `include "mnc_tb_host.svh"
  `include "mnc_tb_upset.svh"
  `include "mnc_tb_regs_tests.svh"
  `include "mnc_tb_tests.svh"
  `include "mnc_tb_upset_tests.svh"
  `include "mnc_tb_upset_directed.svh"
  `include "mnc_tb_upset_wout_tests.svh"
  `include "mnc_tb_jc_tests.svh"
  `include "mnc_tb_dec_tests.svh"
  `include "mnc_tb_fault_tests.svh"
  `include "mnc_tb_abort_tests.svh"
  `include "mnc_tb_codec_tests.svh"
  `include "mnc_tb_protect_tests.svh"
  `include "mnc_tb_cover_tests.svh"
  `include "mnc_tb_cover_jc_tests.svh"
  `include "mnc_tb_cover_close_tests.svh"
  `include "mnc_tb_upset_fifo_tests.svh"
  `include "mnc_tb_cover_bins_tests.svh"
  // The covergroups come last. Placed before the test tasks, they stopped the coverage build
  // with an internal error of the translator ('std' should be imported).
  `include "mnc_tb_cover.svh"

  initial begin
    cycle = 0;
    reset_release_cycle = 0;
    max_cycles = 20_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    run_name = test_name;
    void'($value$plusargs("name=%s", run_name));
    if (!$value$plusargs("sched=%s", sched_path))
      sched_path = "dv/tests/cases/sched/sched_image.hex";
    sb = new(Cfg.ZMax);
    host = new(apb_if, sb, Cfg.RingDepth);
    apb_if.req = '0;

    // A falling edge rather than a low start, so a random start state is reset at once. The
    // synchronizer chains are held high until that edge, because an output that starts low gives the
    // units no edge of their own, and the simulator would clear them only at the first clock.
    reset_seen = 1'b0;
    rst_n = 1'b1;
    force u_dut.u_rst_sync.g_chain[0].u_chain.value_q = '1;
    force u_dut.u_rst_sync.g_chain[1].u_chain.value_q = '1;
    force u_dut.u_rst_sync.g_chain[2].u_chain.value_q = '1;
    #1;
    release u_dut.u_rst_sync.g_chain[0].u_chain.value_q;
    release u_dut.u_rst_sync.g_chain[1].u_chain.value_q;
    release u_dut.u_rst_sync.g_chain[2].u_chain.value_q;
    rst_n = 1'b0;
    run_cover_bins_test(test_name, cover_bins_test);
    if (!cover_bins_test) run_test(test_name);
    if (sb.errors != 0 || u_mem.protocol_errors != 0) begin
      $fatal(1, "FAIL %s: %0d scoreboard errors, %0d AXI protocol errors", run_name, sb.errors,
             u_mem.protocol_errors);
    end
    $display("PASS %s", run_name);
    $finish;
  end

endmodule
