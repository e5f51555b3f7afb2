// Testbench DPI imports into the C reference model and L2 memory
package aby_tb_pkg;

  // Case loading
  import "DPI-C" function int tb_case_load(
    input string cfg,
    input string elf
  );
  import "DPI-C" function void tb_case_launch(
    input  int index,
    output int pc,
    output int arg,
    output int grid_x,
    output int grid_y,
    output int grid_z,
    output int cta_x,
    output int cta_y,
    output int cta_z,
    output int regs,
    output int smem,
    output int glob_base,
    output int glob_limit,
    output int expect_result
  );
  import "DPI-C" function void tb_case_config(
    output int active_limit,
    output int rfc_bypass,
    output longint max_cycles,
    output int expect_fault,
    output int expect_fault_lane
  );

  // L2 backing store
  import "DPI-C" function int tb_l2_read32(input int addr);
  import "DPI-C" function void tb_l2_write8(
    input int addr,
    input int data
  );
  import "DPI-C" function void tb_l2_bus_error(input int addr);

  // Model stepping and retirement
  import "DPI-C" function void tb_set_cycle(input longint now);
  import "DPI-C" function int tb_errors();
  import "DPI-C" function void tb_progress();
  import "DPI-C" function void tb_report_outstanding();
  import "DPI-C" function void tb_error(input string message);
  import "DPI-C" function void tb_launch_pending(input int index);
  import "DPI-C" function void tb_launch_result(
    input int index,
    input int ok
  );
  import "DPI-C" function void tb_kernel_start();
  import "DPI-C" function void tb_warp_launch(
    input int warp,
    input int cta,
    input int pc,
    input int mask,
    input int index,
    input int id_x,
    input int id_y,
    input int id_z
  );
  import "DPI-C" function void tb_issue(
    input int warp,
    input int seq,
    input int pc,
    input int mask,
    input int unit,
    input int rd_en,
    input int rd,
    input int rd_fp
  );
  import "DPI-C" function void tb_wb(
    input int port,
    input int warp,
    input int seq,
    input int pc,
    input int mask,
    input int rd,
    input int rd_en,
    input int rd_fp,
    input int wr_en,
    input int beat,
    input int last,
    input int lanes,
    input bit [1023:0] data,
    input int killed
  );
  import "DPI-C" function void tb_mrfwr(
    input int warp,
    input int seq,
    input int rd,
    input int beat,
    input int lane_mask,
    input int lanes,
    input bit [1023:0] data
  );
  import "DPI-C" function void tb_cta_kill(input int cta);
  import "DPI-C" function int tb_kills();
  import "DPI-C" function int tb_debug_warp(input int warp);
  import "DPI-C" function int tb_debug_regs();
  import "DPI-C" function void tb_debug_check_warp(
    input int warp,
    input int pc,
    input int active,
    input int live
  );
  import "DPI-C" function void tb_debug_check_reg(
    input int warp,
    input int reg_number,
    input int lane,
    input int value
  );
  import "DPI-C" function void tb_warp_done(
    input int warp,
    input int killed
  );
  import "DPI-C" function int tb_check_fault(
    input int cause,
    input int pc,
    input int where_
  );
  import "DPI-C" function int tb_final_check();
  import "DPI-C" function void tb_smem_replays(
    input int banks,
    output longint issued,
    output longint retired
  );
  import "DPI-C" function int tb_counter_model_check(
    input longint issue_used,
    input longint fma_issues,
    input longint sources
  );
  import "DPI-C" function longint tb_dmem_request(
    input int warp,
    input int kind
  );
  import "DPI-C" function int tb_result_lines(
    input int warp,
    input longint number
  );
  import "DPI-C" function longint tb_wb_number(
    input int port,
    input int warp,
    input int seq,
    input int pc,
    input int mask,
    input int rd,
    input int rd_en,
    input int rd_fp,
    input longint now
  );
  import "DPI-C" function longint tb_mrfwr_number(
    input int warp,
    input int seq,
    input int rd,
    input int beat,
    input int lane_mask,
    input int lanes,
    input longint now
  );
  import "DPI-C" function void tb_ambiguous_min(input longint count);
  import "DPI-C" function longint tb_dead_registers();
  import "DPI-C" function longint tb_dead_hints();

endpackage
