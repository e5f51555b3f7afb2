// One integer lane. Stage 1 does the add, compare, shift and logic work and
// forms the four 17 x 17 partial products of a multiply. Stage 2 sums the
// partial products and picks the lane result or the link address. Each
// stage's registers sit on their own gated clock, so a lane that is masked
// off does not toggle. A stage 2 result whose write-back is held waits in the
// skid register. A control target leaves from the stage 1 result, and
// the taken bit goes to a register outside the lane.
module aby_alu_lane
  import aby_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic           clk,
    input  logic           stage1_en,
    input  logic           stage1_mul_en,
    input  logic           stage2_en,
    input  logic           skid_en,
    input  logic           from_skid,
    input  alu_op_e        op,
    input  id_sel_e        id_sel,
    input  logic           use_imm,
    input  logic    [31:0] imm,
    input  logic    [31:0] uniform,
    input  beat_t          beat,
    input  logic    [31:0] a,
    input  logic    [31:0] b,
    input  alu_op_e        stage1_op,
    input  logic           link,
    input  logic    [31:0] link_address,
    output logic    [31:0] value,
    output logic           taken_next,
    output logic    [31:0] jump_target
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned PART_W = 34;
  localparam int unsigned PRODUCT_W = 64;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // Stage 1 operand select
  logic [31:0] operand_b;
  logic [31:0] adder_b;
  logic        subtract;
  logic        signed_compare;

  assign operand_b = use_imm ? imm : b;

  always_comb begin
    adder_b = operand_b;
    if (op == ALU_JALR) begin
      adder_b = imm;
    end else if (op inside {ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU}) begin
      adder_b = b;
    end
  end

  assign subtract = op inside {ALU_SUB, ALU_SLT, ALU_SLTU, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU};
  assign signed_compare = op inside {ALU_SLT, ALU_BLT, ALU_BGE};

  // Adder and comparison
  logic [32:0] sum;
  logic [32:0] sum_a;
  logic [32:0] sum_b;
  logic        less;
  logic        equal;

  assign sum_a = {signed_compare & a[31], a};
  assign sum_b = {signed_compare & adder_b[31], adder_b} ^ {33{subtract}};
  assign sum   = sum_a + sum_b + 33'(subtract);
  assign less  = sum[32];
  assign equal = (a == b);

  // Shifter
  logic [ 4:0] shift_amount;
  logic [31:0] shift_left;
  logic [31:0] shift_right;

  assign shift_amount = operand_b[4:0];
  assign shift_left   = a << shift_amount;
  assign shift_right  = 32'($signed({(op == ALU_SRA) & a[31], a}) >>> shift_amount);

  // Thread identity
  logic [31:0] lane_number;
  logic [31:0] thread_field;

  assign lane_number = 32'({beat, LANE_W'(LANE)});

  always_comb begin
    thread_field = '0;
    case (id_sel)
      ID_TID_X: thread_field = 32'(a[TID_X_LSB+:TID_X_W]);
      ID_TID_Y: thread_field = 32'(a[TID_Y_LSB+:TID_Y_W]);
      ID_TID_Z: thread_field = 32'(a[TID_Z_LSB+:TID_Z_W]);
      ID_LANE:  thread_field = lane_number;
      default:  thread_field = uniform;
    endcase
  end

  // Stage 1 result
  logic [31:0] result1;
  logic        taken1;

  always_comb begin
    result1 = '0;
    case (op)
      ALU_ADD, ALU_SUB: result1 = sum[31:0];
      ALU_SLT, ALU_SLTU: result1 = {31'd0, less};
      ALU_XOR: result1 = a ^ operand_b;
      ALU_OR: result1 = a | operand_b;
      ALU_AND: result1 = a & operand_b;
      ALU_SLL: result1 = shift_left;
      ALU_SRL, ALU_SRA: result1 = shift_right;
      ALU_LUI, ALU_AUIPC, ALU_JAL, ALU_SSY, ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU:
      result1 = uniform;
      ALU_GETID: result1 = thread_field;
      ALU_JALR: result1 = {sum[31:1], 1'b0};
      default: result1 = '0;
    endcase
  end

  always_comb begin
    taken1 = 1'b0;
    case (op)
      ALU_BEQ: taken1 = equal;
      ALU_BNE: taken1 = !equal;
      ALU_BLT, ALU_BLTU: taken1 = less;
      ALU_BGE, ALU_BGEU: taken1 = !less;
      ALU_JAL, ALU_JALR: taken1 = 1'b1;
      ALU_PRED: taken1 = (a != '0);
      default: taken1 = 1'b0;
    endcase
  end

  // Partial products
  logic                     a_signed;
  logic                     b_signed;
  logic signed [  HALF_W:0] a_high;
  logic signed [  HALF_W:0] b_high;
  logic signed [  HALF_W:0] a_low;
  logic signed [  HALF_W:0] b_low;
  logic        [PART_W-1:0] part_low_low;
  logic        [PART_W-1:0] part_low_high;
  logic        [PART_W-1:0] part_high_low;
  logic        [PART_W-1:0] part_high_high;

  assign a_signed = op inside {ALU_MULH, ALU_MULHSU};
  assign b_signed = (op == ALU_MULH);
  assign a_high = $signed({a_signed & a[31], a[31:HALF_W]});
  assign b_high = $signed({b_signed & b[31], b[31:HALF_W]});
  assign a_low = $signed({1'b0, a[HALF_W-1:0]});
  assign b_low = $signed({1'b0, b[HALF_W-1:0]});
  assign part_low_low = PART_W'(PART_W'(a_low) * PART_W'(b_low));
  assign part_low_high = PART_W'(PART_W'(a_low) * PART_W'(b_high));
  assign part_high_low = PART_W'(PART_W'(a_high) * PART_W'(b_low));
  assign part_high_high = PART_W'(PART_W'(a_high) * PART_W'(b_high));

  // Stage 1 registers
  logic stage1_clk;
  logic stage1_mul_clk;
  logic [31:0] stage1_result;
  logic [PART_W-1:0] stage1_low_low;
  logic [PART_W-1:0] stage1_low_high;
  logic [PART_W-1:0] stage1_high_low;
  logic [PART_W-1:0] stage1_high_high;

  aby_clock_gate u_stage1_gate (
      .clk    (clk),
      .en     (stage1_en),
      .test_en(1'b0),
      .gclk   (stage1_clk)
  );

  aby_clock_gate u_stage1_mul_gate (
      .clk    (clk),
      .en     (stage1_mul_en),
      .test_en(1'b0),
      .gclk   (stage1_mul_clk)
  );

  always_ff @(posedge stage1_clk) begin
    stage1_result <= result1;
  end

  assign taken_next  = taken1;
  assign jump_target = stage1_result;

  always_ff @(posedge stage1_mul_clk) begin
    stage1_low_low   <= part_low_low;
    stage1_low_high  <= part_low_high;
    stage1_high_low  <= part_high_low;
    stage1_high_high <= part_high_high;
  end

  // Partial product sum
  logic [PRODUCT_W-1:0] product;

  assign product = PRODUCT_W'(stage1_low_low) + (PRODUCT_W'($signed(
      stage1_low_high
  )) << HALF_W) + (PRODUCT_W'($signed(
      stage1_high_low
  )) << HALF_W) + (PRODUCT_W'($signed(
      stage1_high_high
  )) << (2 * HALF_W));

  // Stage 2 result
  logic [31:0] result2;

  always_comb begin
    case (stage1_op)
      ALU_MUL: result2 = product[31:0];
      ALU_MULH, ALU_MULHSU, ALU_MULHU: result2 = product[63:32];
      default: result2 = stage1_result;
    endcase
    if (link) begin
      result2 = link_address;
    end
  end

  // Stage 2 and skid registers
  logic        stage2_clk;
  logic        skid_clk;
  logic [31:0] skid_value;

  aby_clock_gate u_stage2_gate (
      .clk    (clk),
      .en     (stage2_en),
      .test_en(1'b0),
      .gclk   (stage2_clk)
  );

  aby_clock_gate u_skid_gate (
      .clk    (clk),
      .en     (skid_en),
      .test_en(1'b0),
      .gclk   (skid_clk)
  );

  always_ff @(posedge stage2_clk) begin
    value <= from_skid ? skid_value : result2;
  end

  always_ff @(posedge skid_clk) begin
    skid_value <= result2;
  end

endmodule
