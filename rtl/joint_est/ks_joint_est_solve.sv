// =============================================================================
// ks_joint_est_solve.sv
// Reduced phase-noise system, fraction-free solve in fixed point
// =============================================================================
module ks_joint_est_solve
  import ks_joint_est_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           start,
  input  logic        [             1:0] qhalf,
  input  t_cplx_t     [GRAM_ENTRIES-1:0] gram,
  input  g_cplx_t     [          LAGS:0] lag,
  input  logic signed [ LAG_SHIFT_W-1:0] lag_shift,
  output pbar_t       [      SLOT_W+1:0] pbar,
  output logic                           done,
  output logic                           fallback,
  output logic                           busy
);

  localparam int REG_W = 24;
  localparam int REGS = 24;
  localparam int REG_ID_W = 5;
  localparam int M_W = 48;
  localparam int PROD_W = 2 * REG_W + 1;
  localparam int SUM_W = PROD_W + 2;
  localparam int SHIFT_W = 6;
  localparam int DIAG_LEAD = 20;
  localparam int RECIP_MIN = 256;
  localparam int RECIP_LATENCY = 6;
  localparam int SOLVE_LANES = UNKNOWNS / 2;
  localparam int CENTRE = 2;

  // Results are Q.20, so a quotient n / det is n mant >> (exp - 5)
  localparam int TO_RESULT = 5;

  typedef struct packed {
    logic signed [REG_W-1:0] im;
    logic signed [REG_W-1:0] re;
  } reg_cplx_t;

  typedef struct packed {
    logic signed [M_W-1:0] im;
    logic signed [M_W-1:0] re;
  } m_cplx_t;

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  // Every op of a lane is dst = (d x - y' z') >> shift, rounded and
  // saturated, with d the real part of a register. A reduction step takes
  // its pivot as d and shifts by the pivot's leading one plus one, which
  // keeps the reduced block at the scale of the original. The three ops of a
  // 2x2 closed form share one shift, so their quotients need no correction.
  typedef enum logic [1:0] {
    OP_REDUCE = 2'd0,
    OP_SCALE  = 2'd1,
    OP_RECIP  = 2'd2,
    OP_END    = 2'd3
  } op_kind_e;

  typedef logic [REG_ID_W-1:0] reg_id_t;

  typedef struct packed {
    op_kind_e kind;
    logic     conj_y;
    logic     conj_z;
    reg_id_t  dst;
    reg_id_t  d;
    reg_id_t  x;
    reg_id_t  y;
    reg_id_t  z;
    reg_id_t  lead_a;
    reg_id_t  lead_b;
  } op_t;

  // Register map of a lane
  localparam reg_id_t R_ZERO = 5'd0;
  localparam reg_id_t A00 = 5'd1, A10 = 5'd2, A11 = 5'd3, A20 = 5'd4, A21 = 5'd5;
  localparam reg_id_t A22 = 5'd6, A30 = 5'd7, A31 = 5'd8, A32 = 5'd9, A33 = 5'd10;
  localparam reg_id_t B0 = 5'd11, B1 = 5'd12, B2 = 5'd13, B3 = 5'd14;
  localparam reg_id_t LIMIT0 = 5'd15;
  localparam reg_id_t DET = 5'd16, N_LOW = 5'd17, N_HIGH = 5'd18, U_LOW = 5'd19, U_HIGH = 5'd20;
  localparam reg_id_t LIMIT1 = 5'd21, LIMIT2 = 5'd22, LIMIT3 = 5'd23;
  localparam reg_id_t INPUTS = 5'd16;

  function automatic op_t reduce_op(input reg_id_t dst, input reg_id_t d, input reg_id_t y,
                                    input logic conj_y, input reg_id_t z, input logic conj_z,
                                    input reg_id_t lead_a, input reg_id_t lead_b);
    reduce_op        = '0;
    reduce_op.kind   = OP_REDUCE;
    reduce_op.dst    = dst;
    reduce_op.d      = d;
    reduce_op.x      = dst;
    reduce_op.y      = y;
    reduce_op.conj_y = conj_y;
    reduce_op.z      = z;
    reduce_op.conj_z = conj_z;
    reduce_op.lead_a = lead_a;
    reduce_op.lead_b = lead_b;
  endfunction

  // Entry (i, j) of the block below pivot k: p a_ij - a_ik conj(a_jk)
  function automatic op_t step_op(input reg_id_t dst, input reg_id_t pivot, input reg_id_t y,
                                  input reg_id_t z, input logic conj_z);
    return reduce_op(dst, pivot, y, 1'b0, z, conj_z, pivot, pivot);
  endfunction

  // 2x2 closed form on [a conj(c); c b] u = [f; g], written to fresh registers
  function automatic op_t closed_op(input reg_id_t dst, input reg_id_t d, input reg_id_t x,
                                    input reg_id_t y, input logic conj_y, input reg_id_t z,
                                    input logic conj_z, input reg_id_t a, input reg_id_t b);
    closed_op   = reduce_op(dst, d, y, conj_y, z, conj_z, a, b);
    closed_op.x = x;
  endfunction

  // The pivot limit follows the pivots through the same scaling, so that each
  // scaled pivot is compared with the limit at its own scale
  function automatic op_t limit_op(input reg_id_t dst, input reg_id_t pivot, input reg_id_t limit,
                                   input reg_id_t a, input reg_id_t b);
    return closed_op(dst, pivot, limit, R_ZERO, 1'b0, R_ZERO, 1'b0, a, b);
  endfunction

  function automatic op_t scale_op(input reg_id_t dst, input reg_id_t source);
    scale_op      = '0;
    scale_op.kind = OP_SCALE;
    scale_op.dst  = dst;
    scale_op.y    = source;
  endfunction

  function automatic op_t recip_op(input reg_id_t source);
    recip_op      = '0;
    recip_op.kind = OP_RECIP;
    recip_op.y    = source;
  endfunction

  // Both lanes run the same program. At Q=4 the lower lane holds the system
  // in reverse order, so each lane reduces away two unknowns and solves the
  // remaining 2x2 block, and no back substitution is left. Within a lane the
  // ops issue in order, so the reciprocal comes after the numerators, which
  // are ready first.
  function automatic op_t program_op(input logic [1:0] system, input logic lane,
                                     input logic [4:0] step);
    op_t result;
    result      = '0;
    result.kind = OP_END;

    // The lower lane skips the limit ops, because only the upper lane's
    // pivots are checked
    if (system == 2'd2 && lane) begin
      if (step >= 5'd17) step = step + 5'd3;
      else if (step >= 5'd14) step = step + 5'd2;
      else if (step >= 5'd9) step = step + 5'd1;
    end
    if (system == 2'd1 && !lane) begin
      case (step)
        5'd0:    result = closed_op(DET, A00, A11, A10, 1'b0, A10, 1'b1, A00, A11);
        5'd1:    result = closed_op(N_LOW, A11, B0, A10, 1'b1, B1, 1'b0, A00, A11);
        5'd2:    result = closed_op(N_HIGH, A00, B1, A10, 1'b0, B0, 1'b0, A00, A11);
        5'd3:    result = limit_op(LIMIT1, A00, LIMIT0, A00, A11);
        5'd4:    result = recip_op(DET);
        5'd5:    result = scale_op(U_LOW, N_LOW);
        5'd6:    result = scale_op(U_HIGH, N_HIGH);
        default: result.kind = OP_END;
      endcase
    end else if (system == 2'd2) begin
      case (step)
        // Pivot a00
        5'd0:    result = step_op(A11, A00, A10, A10, 1'b1);
        5'd1:    result = step_op(A31, A00, A30, A10, 1'b1);
        5'd2:    result = step_op(A33, A00, A30, A30, 1'b1);
        5'd3:    result = step_op(A21, A00, A20, A10, 1'b1);
        5'd4:    result = step_op(A32, A00, A30, A20, 1'b1);
        5'd5:    result = step_op(A22, A00, A20, A20, 1'b1);
        5'd6:    result = step_op(B1, A00, A10, B0, 1'b0);
        5'd7:    result = step_op(B2, A00, A20, B0, 1'b0);
        5'd8:    result = step_op(B3, A00, A30, B0, 1'b0);
        5'd9:    result = limit_op(LIMIT1, A00, LIMIT0, A00, A00);
        // Pivot a11
        5'd10:   result = step_op(A33, A11, A31, A31, 1'b1);
        5'd11:   result = step_op(A32, A11, A31, A21, 1'b1);
        5'd12:   result = step_op(A22, A11, A21, A21, 1'b1);
        5'd13:   result = step_op(B2, A11, A21, B1, 1'b0);
        5'd14:   result = step_op(B3, A11, A31, B1, 1'b0);
        5'd15:   result = limit_op(LIMIT2, A11, LIMIT1, A11, A11);
        // Closed form on the block of a22, a32 and a33
        5'd16:   result = closed_op(DET, A22, A33, A32, 1'b0, A32, 1'b1, A22, A33);
        5'd17:   result = closed_op(N_LOW, A33, B2, A32, 1'b1, B3, 1'b0, A22, A33);
        5'd18:   result = closed_op(N_HIGH, A22, B3, A32, 1'b0, B2, 1'b0, A22, A33);
        5'd19:   result = limit_op(LIMIT3, A22, LIMIT2, A22, A33);
        5'd20:   result = recip_op(DET);
        5'd21:   result = scale_op(U_LOW, N_LOW);
        5'd22:   result = scale_op(U_HIGH, N_HIGH);
        default: result.kind = OP_END;
      endcase
    end
    return result;
  endfunction

  // Source entry of each register of the lower lane, and whether it is
  // conjugated
  // Registers that some op of a lane names in a field, so that each operand
  // port selects among those only
  typedef enum int {
    FIELD_D,
    FIELD_X,
    FIELD_Y,
    FIELD_Z,
    FIELD_LEAD_A,
    FIELD_LEAD_B,
    FIELD_DST
  } field_e;

  // verilator lint_off UNUSEDSIGNAL
  // The conjugate flags of an op name no register
  function automatic logic [REGS-1:0] named_in(input field_e field, input logic lane);
    named_in = '0;
    for (int system = 1; system <= 2; system++) begin
      for (int step = 0; step < 32; step++) begin
        op_t op;
        op = program_op(2'(system), lane, 5'(step));
        case (field)
          FIELD_D:      named_in[op.d] = 1'b1;
          FIELD_X:      named_in[op.x] = 1'b1;
          FIELD_Y:      named_in[op.y] = 1'b1;
          FIELD_Z:      named_in[op.z] = 1'b1;
          FIELD_LEAD_A: named_in[op.lead_a] = 1'b1;
          FIELD_LEAD_B: named_in[op.lead_b] = 1'b1;
          default:      if (op.kind == OP_REDUCE || op.kind == OP_SCALE) named_in[op.dst] = 1'b1;
        endcase
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [4:0] reversed_entry(input int index);
    // {conjugate, entry}
    case (index)
      0:       return {1'b0, 4'd9};
      1:       return {1'b1, 4'd8};
      2:       return {1'b0, 4'd5};
      3:       return {1'b1, 4'd7};
      4:       return {1'b1, 4'd4};
      5:       return {1'b0, 4'd2};
      6:       return {1'b1, 4'd6};
      7:       return {1'b1, 4'd3};
      8:       return {1'b1, 4'd1};
      9:       return {1'b0, 4'd0};
      10:      return {1'b0, 4'd13};
      11:      return {1'b0, 4'd12};
      12:      return {1'b0, 4'd11};
      default: return {1'b0, 4'd10};
    endcase
  endfunction

  // Register of the lower lane that takes an entry, {conjugate, index}
  function automatic logic [4:0] reversed_slot(input logic [GRAM_INDEX_W-1:0] entry);
    reversed_slot = '0;
    for (int i = 0; i < GRAM_ENTRIES; i++) begin
      logic [4:0] code;
      code = reversed_entry(i);
      if (code[3:0] == entry) reversed_slot = {code[4], 4'(i)};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Matrix entries
  // ---------------------------------------------------------------------------
  // Entry = lag term - Gram sum for the block, Gram sum - lag term for the
  // right-hand side. Lag d of the block enters conjugated, because its rows
  // are the higher components.
  function automatic logic [3:0] lag_of(input logic [1:0] system,
                                        input logic [GRAM_INDEX_W-1:0] entry);
    // {conjugate, lag}
    if (system == 2'd1) begin
      case (entry)
        4'd1:    return {1'b1, 3'd2};
        4'd10:   return {1'b0, 3'd1};
        4'd11:   return {1'b1, 3'd1};
        default: return {1'b0, 3'd0};
      endcase
    end
    case (entry)
      4'd1:    return {1'b1, 3'd1};
      4'd3:    return {1'b1, 3'd3};
      4'd4:    return {1'b1, 3'd2};
      4'd6:    return {1'b1, 3'd4};
      4'd7:    return {1'b1, 3'd3};
      4'd8:    return {1'b1, 3'd1};
      4'd10:   return {1'b0, 3'd2};
      4'd11:   return {1'b0, 3'd1};
      4'd12:   return {1'b1, 3'd1};
      4'd13:   return {1'b1, 3'd2};
      default: return {1'b0, 3'd0};
    endcase
  endfunction

  typedef enum logic [2:0] {
    S_IDLE = 3'd0,
    S_FORM = 3'd1,
    S_NORM = 3'd2,
    S_LOAD = 3'd3,
    S_RUN  = 3'd4
  } state_e;

  // Entries of the diagonal, and the two entries formed in each load cycle
  localparam int DIAGONALS = 4;
  localparam int LOAD_UNITS = 2;
  localparam int LOAD_STEP_W = 3;

  function automatic logic [GRAM_INDEX_W-1:0] diagonal_entry(input int index);
    case (index)
      0:       return 4'd0;
      1:       return 4'd2;
      2:       return 4'd5;
      default: return 4'd9;
    endcase
  endfunction

  // {valid, entry} formed by a unit in a load cycle. The entries that the
  // first ops of both lanes read come first.
  function automatic logic [GRAM_INDEX_W:0] load_entry(
    input logic [1:0] system, input logic [LOAD_STEP_W-1:0] step, input int unit);
    logic [GRAM_INDEX_W-1:0] first;
    logic [GRAM_INDEX_W-1:0] second;
    logic                    both;
    both = 1'b1;
    if (system == 2'd1) begin
      case (step)
        3'd0:    {first, second} = {4'd0, 4'd2};
        3'd1:    {first, second} = {4'd1, 4'd10};
        default: {first, second, both} = {4'd11, 4'd0, 1'b0};
      endcase
    end else begin
      case (step)
        3'd0:    {first, second} = {4'd0, 4'd2};
        3'd1:    {first, second} = {4'd1, 4'd9};
        3'd2:    {first, second} = {4'd8, 4'd5};
        3'd3:    {first, second} = {4'd3, 4'd6};
        3'd4:    {first, second} = {4'd4, 4'd7};
        3'd5:    {first, second} = {4'd10, 4'd13};
        default: {first, second} = {4'd11, 4'd12};
      endcase
    end
    if (unit == 0) return {1'b1, first};
    return {both, second};
  endfunction

  state_e                         state;
  logic        [             5:0] norm_shift;
  logic        [             5:0] lead;
  logic signed [         M_W-1:0] diagonal_q     [ DIAGONALS];
  logic signed [         M_W-1:0] diagonal_top_q;
  logic        [         M_W-1:0] diagonal_or;
  logic        [ LOAD_STEP_W-1:0] load_step;
  logic        [ LOAD_STEP_W-1:0] load_last;
  logic        [  LOAD_UNITS-1:0] load_valid;
  logic        [GRAM_INDEX_W-1:0] load_index     [LOAD_UNITS];

  function automatic logic signed [M_W-1:0] shift_lag(input logic signed [G_W-1:0] value,
                                                      input logic signed [LAG_SHIFT_W-1:0] amount);
    if (amount < 0) return M_W'(value) >>> (-amount);
    return M_W'(value) <<< amount;
  endfunction

  always_comb begin
    diagonal_or = M_W'(diagonal_q[0]) | M_W'(diagonal_q[1]);
    if (qhalf == 2'd2) diagonal_or |= M_W'(diagonal_q[2]) | M_W'(diagonal_q[3]);
    lead = '0;
    for (int b = 0; b < M_W - 1; b++) begin
      if (diagonal_or[b]) lead = 6'(b);
    end
  end

  // Both saturate symmetrically, so that a conjugate never overflows
  function automatic logic signed [REG_W-1:0] narrow(input logic signed [M_W-1:0] value,
                                                     input logic [5:0] amount);
    logic signed [M_W-1:0] shifted;
    shifted = value >>> amount;
    if (shifted > M_W'((1 << (REG_W - 1)) - 1)) return REG_W'((1 << (REG_W - 1)) - 1);
    if (shifted < -M_W'((1 << (REG_W - 1)) - 1)) return REG_W'(-((1 << (REG_W - 1)) - 1));
    return REG_W'(shifted);
  endfunction

  function automatic logic signed [REG_W-1:0] clamp(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'((1 << (REG_W - 1)) - 1)) return REG_W'((1 << (REG_W - 1)) - 1);
    if (value < -SUM_W'((1 << (REG_W - 1)) - 1)) return REG_W'(-((1 << (REG_W - 1)) - 1));
    return REG_W'(value);
  endfunction

  function automatic logic under(input logic signed [REG_W-1:0] pivot,
                                 input logic signed [REG_W-1:0] limit);
    return pivot <= 0 || pivot < limit;
  endfunction

  function automatic logic [SHIFT_W-1:0] lead_of(input logic [REG_W-1:0] value);
    lead_of = '0;
    for (int b = 0; b < REG_W; b++) begin
      if (value[b]) lead_of = SHIFT_W'(b);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic [SOLVE_LANES-1:0] lane_finished;
  logic                   clear;
  logic                   load;
  logic                   load_first;
  logic                   run;

  assign clear      = state == S_IDLE && start;
  assign load       = state == S_LOAD;
  assign load_first = load && load_step == '0;
  assign run        = state == S_LOAD || state == S_RUN;
  assign load_last  = qhalf == 2'd1 ? LOAD_STEP_W'(2) : LOAD_STEP_W'(6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= S_IDLE;
      norm_shift <= '0;
      load_step  <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        S_IDLE:  if (start) state <= S_FORM;
        S_FORM:  state <= S_NORM;
        S_NORM: begin
          norm_shift <= lead > 6'(DIAG_LEAD) ? lead - 6'(DIAG_LEAD) : '0;
          load_step  <= '0;
          state      <= S_LOAD;
        end
        S_LOAD: begin
          load_step <= load_step + 1'b1;
          if (load_step == load_last) state <= S_RUN;
        end
        S_RUN: begin
          if (&lane_finished) begin
            state <= S_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  assign busy = state != S_IDLE;

  // ---------------------------------------------------------------------------
  // Matrix entries
  // ---------------------------------------------------------------------------
  // The diagonal sets the normalizing shift, so it is formed first. The other
  // entries are formed from the stable inputs in the load cycles, two a
  // cycle, and each one is narrowed as it is written.
  logic signed [M_W-1:0] lag_zero;
  logic signed [M_W-1:0] diagonal_top;

  assign lag_zero = shift_lag(lag[0].re, lag_shift);

  always_ff @(posedge clk) begin
    if (state == S_FORM) begin
      for (int i = 0; i < DIAGONALS; i++) begin
        diagonal_q[i] <= lag_zero - M_W'(gram[diagonal_entry(i)].re);
      end
    end
    if (state == S_NORM) diagonal_top_q <= diagonal_top;
  end

  // Largest diagonal entry of the reduced system
  always_comb begin
    diagonal_top = diagonal_q[0] > diagonal_q[1] ? diagonal_q[0] : diagonal_q[1];
    if (qhalf == 2'd2) begin
      if (diagonal_q[2] > diagonal_top) diagonal_top = diagonal_q[2];
      if (diagonal_q[3] > diagonal_top) diagonal_top = diagonal_q[3];
    end
  end

  function automatic reg_cplx_t form_entry(
    input logic [GRAM_INDEX_W-1:0] entry, input t_cplx_t sum, input g_cplx_t lag_value,
    input logic conjugate, input logic signed [LAG_SHIFT_W-1:0] amount, input logic [5:0] shift);
    m_cplx_t   term;
    m_cplx_t   value;
    reg_cplx_t result;
    term.re = shift_lag(lag_value.re, amount);
    term.im = shift_lag(lag_value.im, amount);
    if (conjugate) term.im = -term.im;
    if (entry >= 4'd10) begin
      value.re = M_W'(sum.re) - term.re;
      value.im = M_W'(sum.im) - term.im;
    end else begin
      value.re = term.re - M_W'(sum.re);
      value.im = term.im - M_W'(sum.im);
    end
    result.re = narrow(value.re, shift);
    result.im = narrow(value.im, shift);
    return result;
  endfunction

  reg_cplx_t load_value[LOAD_UNITS];

  always_comb begin
    for (int u = 0; u < LOAD_UNITS; u++) begin
      logic [GRAM_INDEX_W:0] pick;
      logic [           3:0] code;
      pick = load_entry(qhalf, load_step, u);
      load_valid[u] = load && pick[GRAM_INDEX_W];
      load_index[u] = pick[GRAM_INDEX_W-1:0];
      code = lag_of(qhalf, load_index[u]);
      load_value[u] = form_entry(load_index[u], gram[load_index[u]], lag[code[2:0]], code[3],
                                 lag_shift, norm_shift);
    end
  end

  logic signed [REG_W-1:0] limit_zero;

  assign limit_zero = narrow(diagonal_top_q, norm_shift) >>> PIVOT_FRACTION_LOG;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  reg_cplx_t                   result_low [SOLVE_LANES];
  reg_cplx_t                   result_high[SOLVE_LANES];
  logic      [SOLVE_LANES-1:0] ill_posed;

  for (genvar lane = 0; lane < SOLVE_LANES; lane++) begin : g_lane
    reg_cplx_t                    regs           [          REGS];
    logic        [      REGS-1:0] ready;
    logic        [           4:0] pc;
    op_t                          op;
    logic signed [     REG_W-1:0] pivot;
    reg_cplx_t                    fetch_x;
    reg_cplx_t                    fetch_y;
    reg_cplx_t                    fetch_z;
    logic                         operands_ready;
    logic                         issue;
    logic                         unit_issue;
    logic                         recip_issue;
    logic        [CMUL_LATENCY:0] in_flight;
    reg_id_t                      stage_dst      [CMUL_LATENCY+1];
    logic        [   SHIFT_W-1:0] stage_shift    [CMUL_LATENCY+1];
    logic        [   SHIFT_W-1:0] issue_shift;
    logic                         write_back;
    reg_id_t                      write_dst;
    reg_cplx_t                    written;

    logic        [     REG_W-1:0] lead_a;
    logic        [     REG_W-1:0] lead_b;
    logic        [           5:0] have;

    assign op = program_op(qhalf, lane[0], pc);

    localparam logic [REGS-1:0] D_REGS = named_in(FIELD_D, lane[0]);
    localparam logic [REGS-1:0] X_REGS = named_in(FIELD_X, lane[0]);
    localparam logic [REGS-1:0] Y_REGS = named_in(FIELD_Y, lane[0]);
    localparam logic [REGS-1:0] Z_REGS = named_in(FIELD_Z, lane[0]);
    localparam logic [REGS-1:0] LEAD_A_REGS = named_in(FIELD_LEAD_A, lane[0]);
    localparam logic [REGS-1:0] LEAD_B_REGS = named_in(FIELD_LEAD_B, lane[0]);
    localparam logic [REGS-1:0] DST_REGS = named_in(FIELD_DST, lane[0]);

    // Register reads, each port among the registers that its field names
    always_comb begin
      pivot   = '0;
      fetch_x = '0;
      fetch_y = '0;
      fetch_z = '0;
      lead_a  = '0;
      lead_b  = '0;
      have    = '0;
      for (int r = 0; r < REGS; r++) begin
        if (D_REGS[r] && op.d == reg_id_t'(r)) begin
          pivot   = regs[r].re;
          have[0] = ready[r];
        end
        if (X_REGS[r] && op.x == reg_id_t'(r)) begin
          fetch_x = regs[r];
          have[1] = ready[r];
        end
        if (Y_REGS[r] && op.y == reg_id_t'(r)) begin
          fetch_y = regs[r];
          have[2] = ready[r];
        end
        if (Z_REGS[r] && op.z == reg_id_t'(r)) begin
          fetch_z = regs[r];
          have[3] = ready[r];
        end
        if (LEAD_A_REGS[r] && op.lead_a == reg_id_t'(r)) begin
          lead_a  = regs[r].re;
          have[4] = ready[r];
        end
        if (LEAD_B_REGS[r] && op.lead_b == reg_id_t'(r)) begin
          lead_b  = regs[r].re;
          have[5] = ready[r];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Issue
    // -------------------------------------------------------------------------
    logic                     recip_valid;
    logic                     recip_ready;
    logic [             15:0] recip_out_mant;
    logic [              5:0] recip_out_exp;
    logic [             15:0] recip_mant;
    logic [              5:0] recip_exp;
    logic [             15:0] issue_mant;
    logic [              5:0] issue_exp;
    logic [RECIP_LATENCY-1:0] recip_pending;

    // A reciprocal leaving the pipeline this cycle is taken straight away
    assign issue_mant = recip_ready ? recip_mant : recip_out_mant;
    assign issue_exp  = recip_ready ? recip_exp : recip_out_exp;

    always_comb begin
      case (op.kind)
        OP_REDUCE: operands_ready = &have;
        OP_SCALE:  operands_ready = have[2] && (recip_ready || recip_valid);
        OP_RECIP:  operands_ready = have[2];
        default:   operands_ready = 1'b0;
      endcase
    end

    assign issue       = run && operands_ready;
    assign unit_issue  = issue && (op.kind == OP_REDUCE || op.kind == OP_SCALE);
    assign recip_issue = issue && op.kind == OP_RECIP;

    always_comb begin
      if (op.kind == OP_SCALE) issue_shift = SHIFT_W'(issue_exp) - SHIFT_W'(TO_RESULT);
      else issue_shift = lead_of(lead_a | lead_b) + 1'b1;
    end

    // The last write-back may still be under way, because done is registered
    // and leaves with the written result
    assign lane_finished[lane] = op.kind == OP_END && !(|in_flight[CMUL_LATENCY-1:0])
      && !(|recip_pending);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pc <= '0;
      else if (clear) pc <= '0;
      else if (issue) pc <= pc + 1'b1;
    end

    // -------------------------------------------------------------------------
    // Products
    // -------------------------------------------------------------------------
    logic signed [ REG_W-1:0] y_im;
    logic signed [ REG_W-1:0] z_re;
    logic signed [ REG_W-1:0] z_im;
    logic signed [PROD_W-1:0] dx_re;
    logic signed [PROD_W-1:0] dx_im;
    logic signed [PROD_W-1:0] yz_re;
    logic signed [PROD_W-1:0] yz_im;

    assign y_im = op.conj_y ? -fetch_y.im : fetch_y.im;

    // A quotient takes the reciprocal as a negated real z, so the unit's
    // d x - y z gives n mant with d and x on the zero register.
    always_comb begin
      if (op.kind == OP_SCALE) begin
        z_re = -REG_W'({1'b0, issue_mant});
        z_im = '0;
      end else begin
        z_re = fetch_z.re;
        z_im = op.conj_z ? -fetch_z.im : fetch_z.im;
      end
    end

    // The pivot is real, so d x takes two real products. Their operands wait
    // a cycle so that the products leave together with y z.
    logic signed [ REG_W-1:0] pivot_q [CMUL_LATENCY-1];
    reg_cplx_t                x_q     [CMUL_LATENCY-1];
    logic signed [PROD_W-1:0] dx_re_q;
    logic signed [PROD_W-1:0] dx_im_q;

    always_ff @(posedge clk) begin
      pivot_q[0] <= pivot;
      x_q[0]     <= fetch_x;
      for (int s = 1; s < CMUL_LATENCY - 1; s++) begin
        pivot_q[s] <= pivot_q[s-1];
        x_q[s]     <= x_q[s-1];
      end
      dx_re_q <= x_q[CMUL_LATENCY-2].re * pivot_q[CMUL_LATENCY-2];
      dx_im_q <= x_q[CMUL_LATENCY-2].im * pivot_q[CMUL_LATENCY-2];
    end

    assign dx_re = dx_re_q;
    assign dx_im = dx_im_q;

    ks_joint_est_cmul #(
      .A_W(REG_W),
      .B_W(REG_W)
    ) u_cross_cmul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (unit_issue),
      .a_re (fetch_y.re),
      .a_im (y_im),
      .b_re (z_re),
      .b_im (z_im),
      .p_re (yz_re),
      .p_im (yz_im)
    );

    // -------------------------------------------------------------------------
    // Sum, rounded shift and write-back
    // -------------------------------------------------------------------------
    logic signed [SUM_W-1:0] half;
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_flight <= '0;
      else in_flight <= {in_flight[CMUL_LATENCY-1:0], unit_issue};
    end

    always_ff @(posedge clk) begin
      stage_dst[0]   <= op.dst;
      stage_shift[0] <= issue_shift;
      for (int s = 1; s <= CMUL_LATENCY; s++) begin
        stage_dst[s]   <= stage_dst[s-1];
        stage_shift[s] <= stage_shift[s-1];
      end
    end

    assign half = SUM_W'(1) <<< (stage_shift[CMUL_LATENCY-1] - 1'b1);

    always_ff @(posedge clk) begin
      if (in_flight[CMUL_LATENCY-1]) begin
        sum_re <= SUM_W'(dx_re) - SUM_W'(yz_re) + half;
        sum_im <= SUM_W'(dx_im) - SUM_W'(yz_im) + half;
      end
    end

    assign write_back = in_flight[CMUL_LATENCY];
    assign write_dst  = stage_dst[CMUL_LATENCY];
    assign written.re = clamp(sum_re >>> stage_shift[CMUL_LATENCY]);
    assign written.im = clamp(sum_im >>> stage_shift[CMUL_LATENCY]);

    // -------------------------------------------------------------------------
    // Reciprocal
    // -------------------------------------------------------------------------
    logic [REG_W-2:0] recip_in;

    // A determinant below RECIP_MIN is raised to it, which keeps every shift
    // positive
    always_comb begin
      if (fetch_y.re < REG_W'(RECIP_MIN)) recip_in = (REG_W - 1)'(RECIP_MIN);
      else recip_in = (REG_W - 1)'(fetch_y.re);
    end

    ks_recip #(
      .IN_W (REG_W - 1),
      .OUT_W(16)
    ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_issue),
      .in_value (recip_in),
      .out_valid(recip_valid),
      .out_mant (recip_out_mant),
      .out_exp  (recip_out_exp)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) recip_pending <= '0;
      else recip_pending <= {recip_pending[RECIP_LATENCY-2:0], recip_issue};
    end

    always_ff @(posedge clk) begin
      if (recip_valid) begin
        recip_mant <= recip_out_mant;
        recip_exp  <= recip_out_exp;
      end
    end

    // -------------------------------------------------------------------------
    // Register file
    // -------------------------------------------------------------------------
    // The lower lane takes each entry at its reversed place
    reg_id_t   load_reg [LOAD_UNITS];
    reg_cplx_t load_data[LOAD_UNITS];

    always_comb begin
      for (int u = 0; u < LOAD_UNITS; u++) begin
        logic [4:0] slot;
        slot         = reversed_slot(load_index[u]);
        load_data[u] = load_value[u];
        if (lane == 0) begin
          load_reg[u] = reg_id_t'(load_index[u]) + 1'b1;
        end else begin
          load_reg[u] = reg_id_t'(slot[3:0]) + 1'b1;
          if (slot[4]) load_data[u].im = -load_value[u].im;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready       <= '0;
        recip_ready <= 1'b0;
      end else if (clear) begin
        ready         <= '0;
        ready[R_ZERO] <= 1'b1;
        recip_ready   <= 1'b0;
      end else begin
        for (int u = 0; u < LOAD_UNITS; u++) begin
          if (load_valid[u]) ready[load_reg[u]] <= 1'b1;
        end
        if (load_first) ready[LIMIT0] <= 1'b1;
        if (write_back) ready[write_dst] <= 1'b1;
        if (unit_issue) ready[op.dst] <= 1'b0;
        if (recip_valid) recip_ready <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (clear) begin
        regs[R_ZERO] <= '0;
        for (int r = int'(INPUTS); r < REGS; r++) regs[r] <= '0;
      end else begin
        for (int r = 0; r < REGS; r++) begin
          if (DST_REGS[r] && write_back && write_dst == reg_id_t'(r)) regs[r] <= written;
        end
        for (int u = 0; u < LOAD_UNITS; u++) begin
          for (int r = 1; r < int'(INPUTS) - 1; r++) begin
            if (load_valid[u] && load_reg[u] == reg_id_t'(r)) regs[r] <= load_data[u];
          end
        end
        if (load_first) begin
          regs[LIMIT0].re <= limit_zero;
          regs[LIMIT0].im <= '0;
        end
      end
    end

    assign result_low[lane]  = regs[U_LOW];
    assign result_high[lane] = regs[U_HIGH];

    // Pivots in the order of the unknowns, each against its scaled limit.
    // Only the upper lane holds that order.
    always_comb begin
      ill_posed[lane] = under(regs[A00].re, regs[LIMIT0].re);
      if (qhalf == 2'd1) begin
        ill_posed[lane] = ill_posed[lane] || under(regs[DET].re, regs[LIMIT1].re);
      end else begin
        ill_posed[lane] = ill_posed[lane] || under(regs[A11].re, regs[LIMIT1].re) ||
          under(regs[A22].re, regs[LIMIT2].re) || under(regs[DET].re, regs[LIMIT3].re);
      end
    end

    // -------------------------------------------------------------------------
    // Lane assertions
    // -------------------------------------------------------------------------
    // verilator lint_off SYNCASYNCNET
    a_fields_named :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> D_REGS[op.d] && X_REGS[op.x] && Y_REGS[op.y] && Z_REGS[op.z]
        && LEAD_A_REGS[op.lead_a] && LEAD_B_REGS[op.lead_b]);

    a_write_pending :
    assert property (@(posedge clk) disable iff (!rst_n) write_back |-> !ready[write_dst]);

    for (genvar u = 0; u < LOAD_UNITS; u++) begin : g_load_check
      a_load_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        load_valid[u] |-> !ready[load_reg[u]] && !(write_back && write_dst == load_reg[u]));
    end

    a_positive_shift :
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_issue && op.kind == OP_SCALE |-> issue_exp > 6'(TO_RESULT));

    a_one_recip :
    assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> !recip_ready);
    // verilator lint_on SYNCASYNCNET
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // Results in Q.20 leave rounded to the output's Q.16
  localparam int RESULT_FRAC = 20;

  localparam logic signed [PBAR_W-1:0] PBAR_MAX = PBAR_W'((1 << (PBAR_W - 1)) - 1);
  localparam logic signed [PBAR_W-1:0] PBAR_MIN = PBAR_W'(-(1 << (PBAR_W - 1)));

  function automatic logic signed [PBAR_W-1:0] to_pbar(input logic signed [REG_W-1:0] value);
    logic signed [REG_W-1:0] rounded;
    rounded = (value + REG_W'(1 << (RESULT_FRAC - PBAR_FRAC - 1))) >>> (RESULT_FRAC - PBAR_FRAC);
    if (rounded > REG_W'(PBAR_MAX)) return PBAR_MAX;
    if (rounded < REG_W'(PBAR_MIN)) return PBAR_MIN;
    return PBAR_W'(rounded);
  endfunction

  function automatic logic at_bound(input pbar_t value);
    return value.re == PBAR_MAX || value.re == PBAR_MIN || value.im == PBAR_MAX
      || value.im == PBAR_MIN;
  endfunction

  pbar_t [SLOT_W+1:0] solved;
  logic               bounded;

  // The lower lane holds the unknowns in reverse order
  always_comb begin
    solved            = '0;
    solved[CENTRE].re = PBAR_W'(1 << PBAR_FRAC);
    if (qhalf == 2'd1) begin
      solved[1].re = to_pbar(result_low[0].re);
      solved[1].im = to_pbar(result_low[0].im);
      solved[3].re = to_pbar(result_high[0].re);
      solved[3].im = to_pbar(result_high[0].im);
    end else if (qhalf == 2'd2) begin
      solved[0].re = to_pbar(result_high[1].re);
      solved[0].im = to_pbar(result_high[1].im);
      solved[1].re = to_pbar(result_low[1].re);
      solved[1].im = to_pbar(result_low[1].im);
      solved[3].re = to_pbar(result_low[0].re);
      solved[3].im = to_pbar(result_low[0].im);
      solved[4].re = to_pbar(result_high[0].re);
      solved[4].im = to_pbar(result_high[0].im);
    end
  end

  // Fallback to the unit centre component
  always_comb begin
    bounded = 1'b0;
    for (int slot = 0; slot <= SLOT_W + 1; slot++) begin
      if (slot != CENTRE && at_bound(solved[slot])) bounded = 1'b1;
    end
  end

  assign fallback = ill_posed[0] || bounded;

  always_comb begin
    pbar = solved;
    if (fallback) begin
      pbar            = '0;
      pbar[CENTRE].re = PBAR_W'(1 << PBAR_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == S_IDLE);

  a_system_size :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> qhalf == 2'd1 || qhalf == 2'd2);

  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_LOAD |-> $stable(
    gram
  ) && $stable(
    lag
  ) && $stable(
    lag_shift
  ) && $stable(
    qhalf
  ));

  a_fallback_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && fallback |-> pbar[0] == '0 && pbar[1] == '0 && pbar[3] == '0 && pbar[4] == '0);
  // verilator lint_on SYNCASYNCNET

endmodule
