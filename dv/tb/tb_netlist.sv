module tb_netlist;

  import mnc_pkg::*;
  import mnc_model_pkg::*;
  import mnc_tb_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgZMax96;
  localparam int unsigned MaxMismatches = 10;
  localparam int unsigned SettleCycles = 256;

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

  mnc_tb_scoreboard sb;
  mnc_tb_host       host;

  mnc_tb_apb_if apb_if (.clk_i(clk));

  assign apb_if.rst_n = rst_n;
  assign apb_if.irq   = irq;
  assign apb_if.cycle = cycle;

  mnc_top_zmax96 u_dut (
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

  // control outputs
  logic [7:0] control;
  string      control_names[8] = '{
      "pready", "pslverr", "aw_valid", "w_valid", "b_ready", "ar_valid", "r_ready", "irq"
  };

  assign control = {
    apb_if.resp.pready,
    apb_if.resp.pslverr,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    irq
  };

  // Sampled at the falling edge, half a cycle after the cell models have settled. Unknown values
  // are counted from the first edge of the first reset on, and fail only after its release.
  bit              reset_seen;
  bit              released;
  longint unsigned start_unknown;
  longint unsigned reset_unknown;
  longint unsigned run_unknown;
  longint unsigned run_samples;

  initial begin
    reset_seen    = 1'b0;
    released      = 1'b0;
    reset_unknown = 0;
    run_unknown   = 0;
    run_samples   = 0;
  end

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge rst_n) begin
    if (reset_seen) begin
      reset_release_cycle = cycle;
      released = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (reset_seen && !rst_n && $isunknown(control)) reset_unknown++;
    if (released && rst_n) begin
      run_samples++;
      if ($isunknown(control)) begin
        run_unknown++;
        if (run_unknown <= MaxMismatches) begin
          for (int unsigned i = 0; i < $size(control); i++) begin
            if ($isunknown(control[i])) begin
              sb.fail($sformatf("%s is %b at cycle %0d, %0d cycles after the reset release",
                                control_names[7-i], control[i], cycle,
                                cycle - reset_release_cycle));
            end
          end
        end
      end
    end
  end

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

  `include "mnc_tb_host.svh"

  // job builders, as in the RTL testbench
  function automatic mnc_desc_t job_at(input mnc_desc_t desc, input int unsigned slot);
    mnc_desc_t placed;
    placed = desc;
    set_addresses(placed, InAddr + 64'(slot) * JobStride, OutAddr + 64'(slot) * JobStride,
                  HarqAddr + 64'(slot) * JobStride);
    return placed;
  endfunction

  function automatic longint unsigned in_addr_of(input mnc_desc_t desc);
    return mnc_model_job::addr_of(desc.in_addr_hi, desc.in_addr_lo);
  endfunction

  // tests
  task automatic test_smoke();
    mnc_desc_t desc;
    bring_up();
    desc = job_at(make_desc(ModelBg2, 16, 160, 1, 480, 2, 0, 0, 8, 16'h5301), 0);
    stage_zero_codeword(in_addr_of(desc), total_e(desc), 6, 9);
    host.push(desc, 0);
    host.drain(200_000);
    if (u_mem.ar_count == 0 || u_mem.aw_count == 0) begin
      sb.fail($sformatf("smoke job made %0d reads and %0d writes", u_mem.ar_count, u_mem.aw_count));
    end
    finish_test();
  endtask

  // reset from unknown flops and memories, then register reads and an idle stretch
  task automatic test_reset_x();
    apply_reset();
    host.apb_check(RegId, IdValue);
    host.idle(SettleCycles);
    host.apb_check(RegId, IdValue);
    if (start_unknown == 0) begin
      sb.fail("no control output was unknown before reset, so the run did not start from x");
    end
  endtask

  initial begin
    cycle = 0;
    reset_release_cycle = 0;
    max_cycles = 2_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    run_name = test_name;
    void'($value$plusargs("name=%s", run_name));
    if (!$value$plusargs("sched=%s", sched_path))
      sched_path = "dv/tests/cases/sched/sched_image.hex";
    sb = new(Cfg.ZMax);
    host = new(apb_if, sb, Cfg.RingDepth);
    apb_if.req = '0;

    // nothing is forced, so every flop and macro word starts unknown
    rst_n = 1'b1;
    #1;
    start_unknown = 0;
    for (int unsigned i = 0; i < $size(control); i++) begin
      if ($isunknown(control[i])) start_unknown++;
    end
    $display("tb: %0d of %0d control outputs unknown before reset", start_unknown, $size(control));
    rst_n = 1'b0;
    case (test_name)
      "smoke":   test_smoke();
      "reset_x": test_reset_x();
      default:   $fatal(1, "no netlist test %s", test_name);
    endcase
    if (run_samples == 0) sb.fail("control outputs were never sampled after reset");
    $display("tb: control outputs unknown in %0d cycles of reset and %0d of %0d cycles after it",
             reset_unknown, run_unknown, run_samples);
    if (sb.errors != 0 || u_mem.protocol_errors != 0) begin
      $fatal(1, "FAIL %s: %0d scoreboard errors, %0d AXI protocol errors", run_name, sb.errors,
             u_mem.protocol_errors);
    end
    $display("PASS %s", run_name);
    $finish;
  end

endmodule
