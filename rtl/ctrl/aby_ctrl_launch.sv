// Launch validation and the kernel queue. A K_LAUNCH write starts a three-stage
// check of the staged descriptor (dimensions and register count, then the CTA
// thread count, then whether the CTA fits the carve-out), after which the
// descriptor is either pushed with a fresh kernel id or refused with a reason.
// The queue entry stays at the head until the dispatcher reports the kernel
// done, so the running kernel counts against the four entries.
module aby_ctrl_launch
  import aby_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 4,
  parameter int unsigned KERNEL_ID_W = 4
) (
  input logic clk,
  input logic rst_n,

  // Host writes and reads of the staged descriptor
  input  logic                   wr_ok,
  input  logic [AXIL_ADDR_W-1:0] wr_addr,
  input  logic [AXIL_DATA_W-1:0] wr_data,
  input  logic [AXIL_ADDR_W-1:0] rd_addr,
  output logic [           31:0] stage_rd_data,
  input  logic                   check_start,

  // Result of the check
  output logic                      result_valid,
  output launch_e                   result,
  output logic    [KERNEL_ID_W-1:0] result_id,

  // Queue head toward the dispatcher
  output logic                                head_valid,
  output kparam_t                             head_param,
  output logic    [          KERNEL_ID_W-1:0] head_id,
  output logic    [                      4:0] head_last_lanes,
  input  logic                                pop,
  output logic    [$clog2(QUEUE_DEPTH+1)-1:0] queue_count
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BANK_SHIFT = $clog2(MRF_BANKS);
  localparam int unsigned BEAT_SHIFT = $clog2(BEATS);
  localparam int unsigned MAX_CTA_XY = 1024;
  localparam int unsigned MAX_CTA_Z = 64;
  localparam int unsigned PRODUCT_W = 29;
  localparam int unsigned WARPS_NEEDED_W = PRODUCT_W - 4;

  // Staged kernel descriptor
  logic [31:0] stage_pc;
  logic [31:0] stage_arg;
  logic [15:0] stage_grid_x;
  logic [15:0] stage_grid_y;
  logic [15:0] stage_grid_z;
  logic [10:0] stage_cta_x;
  logic [10:0] stage_cta_y;
  logic [ 6:0] stage_cta_z;
  logic [ 5:0] stage_nx;
  logic [ 5:0] stage_nf;
  logic [16:0] stage_smem;
  logic [31:0] stage_glob_base;
  logic [31:0] stage_glob_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_pc <= '0;
      stage_arg <= '0;
      stage_grid_x <= '0;
      stage_grid_y <= '0;
      stage_grid_z <= '0;
      stage_cta_x <= '0;
      stage_cta_y <= '0;
      stage_cta_z <= '0;
      stage_nx <= '0;
      stage_nf <= '0;
      stage_smem <= '0;
      stage_glob_base <= '0;
      stage_glob_limit <= '0;
    end else if (wr_ok) begin
      unique case (wr_addr)
        REG_K_PC: stage_pc <= wr_data;
        REG_K_ARG: stage_arg <= wr_data;
        REG_K_GRID_X: stage_grid_x <= wr_data[15:0];
        REG_K_GRID_Y: stage_grid_y <= wr_data[15:0];
        REG_K_GRID_Z: stage_grid_z <= wr_data[15:0];
        REG_K_CTA_X: stage_cta_x <= wr_data[10:0];
        REG_K_CTA_Y: stage_cta_y <= wr_data[10:0];
        REG_K_CTA_Z: stage_cta_z <= wr_data[6:0];
        REG_K_REGS: begin
          stage_nx <= wr_data[5:0];
          stage_nf <= wr_data[13:8];
        end
        REG_K_SMEM: stage_smem <= wr_data[16:0];
        REG_K_GLOB_BASE: stage_glob_base <= wr_data;
        REG_K_GLOB_LIMIT: stage_glob_limit <= wr_data;
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    stage_rd_data = '0;
    unique case (rd_addr)
      REG_K_PC: stage_rd_data = stage_pc;
      REG_K_ARG: stage_rd_data = stage_arg;
      REG_K_GRID_X: stage_rd_data[15:0] = stage_grid_x;
      REG_K_GRID_Y: stage_rd_data[15:0] = stage_grid_y;
      REG_K_GRID_Z: stage_rd_data[15:0] = stage_grid_z;
      REG_K_CTA_X: stage_rd_data[10:0] = stage_cta_x;
      REG_K_CTA_Y: stage_rd_data[10:0] = stage_cta_y;
      REG_K_CTA_Z: stage_rd_data[6:0] = stage_cta_z;
      REG_K_REGS: begin
        stage_rd_data[5:0]  = stage_nx;
        stage_rd_data[13:8] = stage_nf;
      end
      REG_K_SMEM: stage_rd_data[16:0] = stage_smem;
      REG_K_GLOB_BASE: stage_rd_data = stage_glob_base;
      REG_K_GLOB_LIMIT: stage_rd_data = stage_glob_limit;
      default: begin
      end
    endcase
  end

  // Field checks and register carve-out
  logic                      stage1_valid_q;
  logic                      zero_dim_q;
  logic                      regs_bad_q;
  logic                      dims_bad_q;
  logic                      smem_bad_q;
  logic                      window_bad_q;
  logic [6:0]                regs_q;
  logic [6:0]                rows_q;
  logic [21:0]               cta_xy_q;

  logic                      zero_dim;
  logic                      regs_bad;
  logic                      dims_bad;
  logic                      smem_bad;
  logic                      window_bad;
  logic [6:0]                regs;
  logic [6:0]                chunks;

  assign zero_dim = (stage_grid_x == '0) || (stage_grid_y == '0) || (stage_grid_z == '0) ||
                    (stage_cta_x == '0) || (stage_cta_y == '0) || (stage_cta_z == '0);
  assign regs = 7'(stage_nx) + 7'(stage_nf);
  assign regs_bad = (stage_nx == '0) || (stage_nx > 6'd32) || (stage_nf > 6'd32) ||
                    (regs > 7'(REGS));
  assign dims_bad = (stage_cta_x > 11'(MAX_CTA_XY)) || (stage_cta_y > 11'(MAX_CTA_XY)) ||
                    (stage_cta_z > 7'(MAX_CTA_Z));
  assign smem_bad = stage_smem > 17'(SMEM_BYTES);
  assign window_bad = (stage_glob_base < SHARED_WINDOW) || (stage_glob_limit <= stage_glob_base) ||
                      (stage_pc[1:0] != 2'b00);
  assign chunks = (regs + 7'(MRF_BANKS - 1)) >> BANK_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= check_start;
    end
  end

  always_ff @(posedge clk) begin
    if (check_start) begin
      zero_dim_q <= zero_dim;
      regs_bad_q <= regs_bad;
      dims_bad_q <= dims_bad;
      smem_bad_q <= smem_bad;
      window_bad_q <= window_bad;
      regs_q <= regs;
      rows_q <= chunks << BEAT_SHIFT;
      cta_xy_q <= stage_cta_x * stage_cta_y;
    end
  end

  // CTA thread count
  logic                      stage2_valid_q;
  logic [PRODUCT_W-1:0]      threads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      threads_q <= PRODUCT_W'(cta_xy_q) * PRODUCT_W'(stage_cta_z);
    end
  end

  // Warp slots and verdict
  logic [WARPS_NEEDED_W-1:0] warps_needed;
  logic                      warps_over;
  logic [12:0]               rows_needed;
  logic                      threads_bad;
  launch_e                   verdict;
  logic                      queue_full;
  logic                      push;

  assign warps_needed = WARPS_NEEDED_W'((threads_q + PRODUCT_W'(THREADS - 1)) >> 5);
  assign warps_over = warps_needed > WARPS_NEEDED_W'(WARPS);
  assign rows_needed = 13'(warps_needed[5:0]) * 13'(rows_q);
  assign threads_bad = dims_bad_q || warps_over || (rows_needed > 13'(MRF_ROWS));
  assign queue_full = queue_count == COUNT_W'(QUEUE_DEPTH);

  always_comb begin
    if (queue_full) begin
      verdict = LAUNCH_QUEUE_FULL;
    end else if (zero_dim_q) begin
      verdict = LAUNCH_ZERO_DIM;
    end else if (regs_bad_q) begin
      verdict = LAUNCH_REGS;
    end else if (threads_bad) begin
      verdict = LAUNCH_THREADS;
    end else if (smem_bad_q) begin
      verdict = LAUNCH_SMEM;
    end else if (window_bad_q) begin
      verdict = LAUNCH_WINDOW;
    end else begin
      verdict = LAUNCH_OK;
    end
  end

  assign push = stage2_valid_q && (verdict == LAUNCH_OK);

  // Result toward the host registers
  logic [KERNEL_ID_W-1:0] next_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result <= LAUNCH_OK;
      result_id <= '0;
      next_id_q <= '0;
    end else begin
      result_valid <= stage2_valid_q;
      if (stage2_valid_q) begin
        result <= verdict;
        result_id <= push ? next_id_q : '0;
      end
      if (push) begin
        next_id_q <= next_id_q + 1'b1;
      end
    end
  end

  // Queue storage
  kparam_t [QUEUE_DEPTH-1:0]                entry_param_q;
  logic [QUEUE_DEPTH-1:0][KERNEL_ID_W-1:0]  entry_id_q;
  logic [QUEUE_DEPTH-1:0][4:0]              entry_last_lanes_q;
  logic [PTR_W-1:0]                         head_q;
  logic [PTR_W-1:0]                         tail_q;
  kparam_t                                  push_param;

  always_comb begin
    push_param = '0;
    push_param.entry_pc = stage_pc;
    push_param.arg_ptr = stage_arg;
    push_param.grid_x = stage_grid_x;
    push_param.grid_y = stage_grid_y;
    push_param.grid_z = stage_grid_z;
    push_param.cta_x = stage_cta_x;
    push_param.cta_y = stage_cta_y;
    push_param.cta_z = stage_cta_z;
    push_param.nx = stage_nx;
    push_param.nf = stage_nf;
    push_param.regs = regs_q;
    push_param.rows_per_warp = rows_q;
    push_param.warps_per_cta = warps_needed[5:0];
    push_param.smem_bytes = stage_smem;
    push_param.glob_base = stage_glob_base;
    push_param.glob_limit = stage_glob_limit;
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_param_q[tail_q] <= push_param;
      entry_id_q[tail_q] <= next_id_q;
      entry_last_lanes_q[tail_q] <= threads_q[4:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      queue_count <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      queue_count <= queue_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign head_valid = queue_count != '0;
  assign head_param = entry_param_q[head_q];
  assign head_id = entry_id_q[head_q];
  assign head_last_lanes = entry_last_lanes_q[head_q];

endmodule
