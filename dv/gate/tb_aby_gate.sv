// Gate-level testbench: one launch of a case on the synthesized aby_sm, final memory against the model
module tb_aby_gate;
  import aby_pkg::*;
  import aby_tb_pkg::*;

  import "DPI-C" function int aby_gate_model_check(
    input string cfg,
    input string elf
  );

  `include "aby_tb_harness.svh"

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle > max_cycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_idle();
    logic [31:0] status;
    forever begin
      u_host.read_ok(REG_STATUS, status);
      if (!status[1] && status[4:2] == 0) break;
      repeat (50) @(posedge clk);
    end
  endtask

  initial begin
    string cfg;
    string elf;
    int pc, arg, gx, gy, gz, cx, cy, cz, regs, smem, base, limit, expect_result;
    int active_limit, rfc_bypass, expect_fault, expect_fault_lane;
    int problems;
    logic [31:0] value;
    logic [1:0] resp;

    rst_n = 0;
    max_cycles = 0;
    if (!$value$plusargs("case=%s", cfg) || !$value$plusargs("elf=%s", elf))
      $fatal(1, "usage: +case=<cfg> +elf=<program>");
    if (tb_case_load(cfg, elf) != 1) $fatal(1, "case %s does not load one launch", cfg);
    tb_case_config(active_limit, rfc_bypass, max_cycles, expect_fault, expect_fault_lane);
    if (max_cycles == 0) max_cycles = 200000;

    repeat (10) @(posedge clk);
    rst_n <= 1;

    u_host.read_ok(REG_ID, value);
    if (value != 32'h4142_5931) $fatal(1, "ID reads 0x%08x", value);

    // One launch, written register by register as the host driver does
    tb_case_launch(0, pc, arg, gx, gy, gz, cx, cy, cz, regs, smem, base, limit, expect_result);
    u_host.write_ok(REG_K_PC, pc);
    u_host.write_ok(REG_K_ARG, arg);
    u_host.write_ok(REG_K_GRID_X, gx);
    u_host.write_ok(REG_K_GRID_Y, gy);
    u_host.write_ok(REG_K_GRID_Z, gz);
    u_host.write_ok(REG_K_CTA_X, cx);
    u_host.write_ok(REG_K_CTA_Y, cy);
    u_host.write_ok(REG_K_CTA_Z, cz);
    u_host.write_ok(REG_K_REGS, regs);
    u_host.write_ok(REG_K_SMEM, smem);
    u_host.write_ok(REG_K_GLOB_BASE, base);
    u_host.write_ok(REG_K_GLOB_LIMIT, limit);
    u_host.write(REG_K_LAUNCH, 1, resp);
    u_host.read_ok(REG_K_LAUNCH_STATUS, value);
    if (value[3:0] != LAUNCH_OK) $fatal(1, "launch refused with status %0d", value[3:0]);
    wait_idle();

    u_host.read_ok(REG_K_DONE, value);
    if (value[15:0] != 16'd1 || value[16]) $fatal(1, "K_DONE reads 0x%08x", value);
    u_host.read_ok(REG_FAULT_CAUSE, value);
    if (value != 0) $fatal(1, "fault cause %0d", value);

    // Whole memory against a model run of the same case
    problems = aby_gate_model_check(cfg, elf);
    if (problems != 0 || tb_errors() != 0) begin
      $display("FAIL gate %s: %0d differences from the model, %0d testbench errors", cfg, problems,
               tb_errors());
      $fatal(1, "mismatch");
    end
    $display("PASS gate %s in %0d cycles", cfg, cycle);
    $finish;
  end

endmodule
