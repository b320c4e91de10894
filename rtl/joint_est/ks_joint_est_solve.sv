// =============================================================================
// ks_joint_est_solve.sv
// Reduced phase-noise system, LDL solve in fixed point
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
  output logic                           busy
);

  localparam int REG_W = 24;
  localparam int REGS = 32;
  localparam int REG_ID_W = 5;
  localparam int M_W = 48;
  localparam int PROD_W = 2 * REG_W + 1;
  localparam int ACC_W = 44;
  localparam int FIXED_SHIFT = 18;
  localparam int DIAG_LEAD = 20;
  localparam int RECIP_MIN = 256;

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
  // Register 0 holds zero, 1 to 10 the lower triangle of the off-centre
  // block, 11 to 14 the right-hand side, 15 to 20 the factor L and 21 to 24
  // the result.
  typedef enum logic [1:0] {
    OP_MAC   = 2'd0,
    OP_RECIP = 2'd1,
    OP_END   = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e            kind;
    logic                negate;
    logic                conj_y;
    logic                conj_z;
    logic                scale;
    logic [1:0]          recip;
    logic [2:0]          offset;
    logic [REG_ID_W-1:0] dst;
    logic [REG_ID_W-1:0] x;
    logic [REG_ID_W-1:0] y;
    logic [REG_ID_W-1:0] z;
  } op_t;

  localparam logic [REG_ID_W-1:0] R_ZERO = 5'd0;
  localparam logic [REG_ID_W-1:0] A00 = 5'd1, A10 = 5'd2, A11 = 5'd3, A20 = 5'd4, A21 = 5'd5;
  localparam logic [REG_ID_W-1:0] A22 = 5'd6, A30 = 5'd7, A31 = 5'd8, A32 = 5'd9, A33 = 5'd10;
  localparam logic [REG_ID_W-1:0] B0 = 5'd11, B1 = 5'd12, B2 = 5'd13, B3 = 5'd14;
  localparam logic [REG_ID_W-1:0] L10 = 5'd15, L20 = 5'd16, L21 = 5'd17;
  localparam logic [REG_ID_W-1:0] L30 = 5'd18, L31 = 5'd19, L32 = 5'd20;
  localparam logic [REG_ID_W-1:0] U0 = 5'd21, U1 = 5'd22, U2 = 5'd23, U3 = 5'd24;

  // A reciprocal's product is shifted by exp - 3 into L (Q.18) and by
  // exp - 5 into a result (Q.20)
  localparam logic [2:0] TO_FACTOR = 3'd3;
  localparam logic [2:0] TO_RESULT = 3'd5;

  function automatic op_t recip_op(input logic [1:0] index, input logic [REG_ID_W-1:0] source);
    recip_op       = '0;
    recip_op.kind  = OP_RECIP;
    recip_op.recip = index;
    recip_op.y     = source;
  endfunction

  function automatic op_t scale_op(input logic [REG_ID_W-1:0] dst,
                                   input logic [REG_ID_W-1:0] source, input logic [1:0] index,
                                   input logic [2:0] offset);
    scale_op        = '0;
    scale_op.kind   = OP_MAC;
    scale_op.scale  = 1'b1;
    scale_op.recip  = index;
    scale_op.offset = offset;
    scale_op.dst    = dst;
    scale_op.x      = R_ZERO;
    scale_op.y      = source;
  endfunction

  // dst = dst - y' z', the primes conjugating where asked
  function automatic op_t mac_op(input logic [REG_ID_W-1:0] dst, input logic conj_y,
                                 input logic [REG_ID_W-1:0] y, input logic conj_z,
                                 input logic [REG_ID_W-1:0] z);
    mac_op        = '0;
    mac_op.kind   = OP_MAC;
    mac_op.negate = 1'b1;
    mac_op.conj_y = conj_y;
    mac_op.conj_z = conj_z;
    mac_op.dst    = dst;
    mac_op.x      = dst;
    mac_op.y      = y;
    mac_op.z      = z;
  endfunction

  // Each column of the right-looking LDL^H scales its pivot's reciprocal into
  // L, then updates the trailing block and the right-hand side in place. The
  // ops on the pivot path come first, so in-order issue waits least.
  function automatic op_t program_op(input logic [1:0] system, input logic [5:0] step);
    op_t result;
    result      = '0;
    result.kind = OP_END;
    if (system == 2'd1) begin
      case (step)
        6'd0:    result = recip_op(2'd0, A00);
        6'd1:    result = scale_op(L10, A10, 2'd0, TO_FACTOR);
        6'd2:    result = mac_op(A11, 1'b0, L10, 1'b1, A10);
        6'd3:    result = recip_op(2'd1, A11);
        6'd4:    result = mac_op(B1, 1'b0, L10, 1'b0, B0);
        6'd5:    result = scale_op(U0, B0, 2'd0, TO_RESULT);
        6'd6:    result = scale_op(U1, B1, 2'd1, TO_RESULT);
        6'd7:    result = mac_op(U0, 1'b1, L10, 1'b0, U1);
        default: result.kind = OP_END;
      endcase
    end else begin
      case (step)
        // Column 0
        6'd0:    result = recip_op(2'd0, A00);
        6'd1:    result = scale_op(L10, A10, 2'd0, TO_FACTOR);
        6'd2:    result = scale_op(L20, A20, 2'd0, TO_FACTOR);
        6'd3:    result = scale_op(L30, A30, 2'd0, TO_FACTOR);
        6'd4:    result = mac_op(A11, 1'b0, L10, 1'b1, A10);
        6'd5:    result = recip_op(2'd1, A11);
        6'd6:    result = mac_op(A21, 1'b0, L20, 1'b1, A10);
        6'd7:    result = mac_op(A31, 1'b0, L30, 1'b1, A10);
        6'd8:    result = mac_op(A22, 1'b0, L20, 1'b1, A20);
        6'd9:    result = mac_op(A32, 1'b0, L30, 1'b1, A20);
        6'd10:   result = mac_op(A33, 1'b0, L30, 1'b1, A30);
        6'd11:   result = mac_op(B1, 1'b0, L10, 1'b0, B0);
        6'd12:   result = mac_op(B2, 1'b0, L20, 1'b0, B0);
        6'd13:   result = mac_op(B3, 1'b0, L30, 1'b0, B0);
        // Column 1
        6'd14:   result = scale_op(L21, A21, 2'd1, TO_FACTOR);
        6'd15:   result = scale_op(L31, A31, 2'd1, TO_FACTOR);
        6'd16:   result = mac_op(A22, 1'b0, L21, 1'b1, A21);
        6'd17:   result = recip_op(2'd2, A22);
        6'd18:   result = mac_op(A32, 1'b0, L31, 1'b1, A21);
        6'd19:   result = mac_op(A33, 1'b0, L31, 1'b1, A31);
        6'd20:   result = mac_op(B2, 1'b0, L21, 1'b0, B1);
        6'd21:   result = mac_op(B3, 1'b0, L31, 1'b0, B1);
        // Column 2
        6'd22:   result = scale_op(L32, A32, 2'd2, TO_FACTOR);
        6'd23:   result = mac_op(A33, 1'b0, L32, 1'b1, A32);
        6'd24:   result = recip_op(2'd3, A33);
        6'd25:   result = mac_op(B3, 1'b0, L32, 1'b0, B2);
        // Diagonal scaling and back substitution, column by column
        6'd26:   result = scale_op(U0, B0, 2'd0, TO_RESULT);
        6'd27:   result = scale_op(U1, B1, 2'd1, TO_RESULT);
        6'd28:   result = scale_op(U2, B2, 2'd2, TO_RESULT);
        6'd29:   result = scale_op(U3, B3, 2'd3, TO_RESULT);
        6'd30:   result = mac_op(U2, 1'b1, L32, 1'b0, U3);
        6'd31:   result = mac_op(U1, 1'b1, L31, 1'b0, U3);
        6'd32:   result = mac_op(U0, 1'b1, L30, 1'b0, U3);
        6'd33:   result = mac_op(U1, 1'b1, L21, 1'b0, U2);
        6'd34:   result = mac_op(U0, 1'b1, L20, 1'b0, U2);
        6'd35:   result = mac_op(U0, 1'b1, L10, 1'b0, U1);
        default: result.kind = OP_END;
      endcase
    end
    return result;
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
    S_IDLE  = 3'd0,
    S_LAGS  = 3'd1,
    S_FORM  = 3'd2,
    S_NORM  = 3'd3,
    S_LOAD  = 3'd4,
    S_RUN   = 3'd5,
    S_DRAIN = 3'd6
  } state_e;

  state_e                     state;
  m_cplx_t [          LAGS:0] lag_q;
  m_cplx_t [GRAM_ENTRIES-1:0] entry_q;
  logic    [             5:0] norm_shift;
  logic    [         M_W-1:0] diagonal_or;
  logic    [             5:0] lead;

  function automatic logic signed [M_W-1:0] shift_lag(input logic signed [G_W-1:0] value,
                                                      input logic signed [LAG_SHIFT_W-1:0] amount);
    if (amount < 0) return M_W'(value) >>> (-amount);
    return M_W'(value) <<< amount;
  endfunction

  m_cplx_t lag_term[GRAM_ENTRIES];

  always_comb begin
    for (int e = 0; e < GRAM_ENTRIES; e++) begin
      logic [3:0] code;
      code = lag_of(qhalf, GRAM_INDEX_W'(e));
      lag_term[e].re = lag_q[code[2:0]].re;
      lag_term[e].im = code[3] ? -lag_q[code[2:0]].im : lag_q[code[2:0]].im;
    end
  end

  always_comb begin
    diagonal_or = '0;
    diagonal_or |= entry_q[0].re | entry_q[2].re;
    if (qhalf == 2'd2) diagonal_or |= entry_q[5].re | entry_q[9].re;
    lead = '0;
    for (int b = 0; b < M_W - 1; b++) begin
      if (diagonal_or[b]) lead = 6'(b);
    end
  end

  function automatic logic signed [REG_W-1:0] narrow(input logic signed [M_W-1:0] value,
                                                     input logic [5:0] amount);
    logic signed [M_W-1:0] shifted;
    shifted = value >>> amount;
    if (shifted > M_W'((1 << (REG_W - 1)) - 1)) return REG_W'((1 << (REG_W - 1)) - 1);
    if (shifted < -M_W'(1 << (REG_W - 1))) return REG_W'(-(1 << (REG_W - 1)));
    return REG_W'(shifted);
  endfunction

  function automatic logic signed [REG_W-1:0] clamp(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'((1 << (REG_W - 1)) - 1)) return REG_W'((1 << (REG_W - 1)) - 1);
    if (value < -ACC_W'(1 << (REG_W - 1))) return REG_W'(-(1 << (REG_W - 1)));
    return REG_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Register file and scoreboard
  // ---------------------------------------------------------------------------
  reg_cplx_t                regs           [    REGS];
  logic      [    REGS-1:0] ready;
  logic      [        15:0] recip_mant     [UNKNOWNS];
  logic      [         5:0] recip_exp      [UNKNOWNS];
  logic      [UNKNOWNS-1:0] recip_ready;
  logic      [         5:0] pc;
  op_t                      op;
  logic                     operands_ready;
  logic                     issue;
  logic                     load;
  logic                     write_back;
  logic      [REG_ID_W-1:0] written_dst;
  reg_cplx_t                written;
  reg_cplx_t                fetch_x;
  reg_cplx_t                fetch_y;
  reg_cplx_t                fetch_z;
  logic                     have_x;
  logic                     have_y;
  logic                     have_z;

  localparam int PIPE = CMUL_LATENCY + 2;

  logic [ PIPE-1:0] in_flight;
  logic             recip_busy;
  logic             recip_bypass;

  logic             recip_issue;
  logic [REG_W-2:0] recip_in;
  logic             recip_valid;
  logic [     15:0] recip_out_mant;
  logic [      5:0] recip_out_exp;
  logic [      1:0] recip_index    [7];
  logic [      6:0] recip_pending;

  assign op = program_op(qhalf, pc);

  // A result being written this cycle is taken straight from the write port
  always_comb begin
    fetch_x = regs[op.x];
    fetch_y = regs[op.y];
    fetch_z = regs[op.z];
    have_x  = ready[op.x];
    have_y  = ready[op.y];
    have_z  = ready[op.z];
    if (write_back && written_dst == op.x) begin
      fetch_x = written;
      have_x  = 1'b1;
    end
    if (write_back && written_dst == op.y) begin
      fetch_y = written;
      have_y  = 1'b1;
    end
    if (write_back && written_dst == op.z) begin
      fetch_z = written;
      have_z  = 1'b1;
    end
  end

  always_comb begin
    operands_ready = 1'b1;
    if (op.kind == OP_RECIP) begin
      operands_ready = have_y;
    end else if (op.kind == OP_MAC) begin
      if (!have_x || !have_y) operands_ready = 1'b0;
      if (op.scale ? !(recip_ready[op.recip] || recip_bypass) : !have_z) operands_ready = 1'b0;
    end
  end

  assign issue = state == S_RUN && op.kind != OP_END && operands_ready;
  assign load  = state == S_LOAD;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= S_IDLE;
      pc         <= '0;
      norm_shift <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        S_IDLE:  if (start) state <= S_LAGS;
        S_LAGS:  state <= S_FORM;
        S_FORM:  state <= S_NORM;
        S_NORM: begin
          norm_shift <= lead > 6'(DIAG_LEAD) ? lead - 6'(DIAG_LEAD) : '0;
          state      <= S_LOAD;
        end
        S_LOAD: begin
          pc    <= '0;
          state <= S_RUN;
        end
        S_RUN: begin
          if (issue) pc <= pc + 1'b1;
          if (op.kind == OP_END) state <= S_DRAIN;
        end
        S_DRAIN: begin
          if (!(|in_flight) && !recip_busy) begin
            state <= S_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  assign busy = state != S_IDLE;

  always_ff @(posedge clk) begin
    if (state == S_LAGS) begin
      for (int d = 0; d <= LAGS; d++) begin
        lag_q[d].re <= shift_lag(lag[d].re, lag_shift);
        lag_q[d].im <= shift_lag(lag[d].im, lag_shift);
      end
    end
    if (state == S_FORM) begin
      for (int e = 0; e < GRAM_ENTRIES; e++) begin
        if (e >= 10) begin
          entry_q[e].re <= M_W'(gram[e].re) - lag_term[e].re;
          entry_q[e].im <= M_W'(gram[e].im) - lag_term[e].im;
        end else begin
          entry_q[e].re <= lag_term[e].re - M_W'(gram[e].re);
          entry_q[e].im <= lag_term[e].im - M_W'(gram[e].im);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply-add pipeline
  // ---------------------------------------------------------------------------
  // Issue, products, sums, rounded shift, then dst = x -+ product is written
  // and ready in the next cycle.
  op_t                      stage_op     [          PIPE];
  reg_cplx_t                operand_x    [          PIPE];
  logic signed [ REG_W-1:0] operand_y_re;
  logic signed [ REG_W-1:0] operand_y_im;
  logic signed [ REG_W-1:0] operand_z_re;
  logic signed [ REG_W-1:0] operand_z_im;
  logic        [       5:0] stage_shift  [CMUL_LATENCY+1];
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;
  logic signed [ ACC_W-1:0] term_re;
  logic signed [ ACC_W-1:0] term_im;
  logic signed [ ACC_W-1:0] result_re;
  logic signed [ ACC_W-1:0] result_im;
  logic                     mac_issue;
  logic        [      15:0] issue_mant;
  logic        [       5:0] issue_exp;

  assign mac_issue   = issue && op.kind == OP_MAC;
  assign write_back  = in_flight[PIPE-1];
  assign written_dst = stage_op[PIPE-1].dst;
  assign written.re  = clamp(result_re);
  assign written.im  = clamp(result_im);
  assign issue_mant  = recip_bypass ? recip_out_mant : recip_mant[op.recip];
  assign issue_exp   = recip_bypass ? recip_out_exp : recip_exp[op.recip];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= {in_flight[PIPE-2:0], mac_issue};
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= op;
    for (int s = 1; s < PIPE; s++) stage_op[s] <= stage_op[s-1];
    if (mac_issue) begin
      operand_x[0] <= fetch_x;
      operand_y_re <= fetch_y.re;
      operand_y_im <= op.conj_y ? -fetch_y.im : fetch_y.im;
      if (op.scale) begin
        operand_z_re   <= REG_W'({1'b0, issue_mant});
        operand_z_im   <= '0;
        stage_shift[0] <= issue_exp - 6'(op.offset);
      end else begin
        operand_z_re   <= fetch_z.re;
        operand_z_im   <= op.conj_z ? -fetch_z.im : fetch_z.im;
        stage_shift[0] <= 6'(FIXED_SHIFT);
      end
    end
    for (int s = 1; s < PIPE; s++) operand_x[s] <= operand_x[s-1];
    for (int s = 1; s <= CMUL_LATENCY; s++) stage_shift[s] <= stage_shift[s-1];
  end

  ks_joint_est_cmul #(
    .A_W(REG_W),
    .B_W(REG_W)
  ) u_cmul (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (in_flight[0]),
    .a_re (operand_y_re),
    .a_im (operand_y_im),
    .b_re (operand_z_re),
    .b_im (operand_z_im),
    .p_re (prod_re),
    .p_im (prod_im)
  );

  logic signed [PROD_W-1:0] half;

  assign half = PROD_W'(1) <<< (stage_shift[CMUL_LATENCY] - 6'd1);

  always_ff @(posedge clk) begin
    if (in_flight[CMUL_LATENCY]) begin
      term_re <= ACC_W'((prod_re + half) >>> stage_shift[CMUL_LATENCY]);
      term_im <= ACC_W'((prod_im + half) >>> stage_shift[CMUL_LATENCY]);
    end
  end

  always_comb begin
    if (stage_op[PIPE-1].negate) begin
      result_re = ACC_W'(operand_x[PIPE-1].re) - term_re;
      result_im = ACC_W'(operand_x[PIPE-1].im) - term_im;
    end else begin
      result_re = ACC_W'(operand_x[PIPE-1].re) + term_re;
      result_im = ACC_W'(operand_x[PIPE-1].im) + term_im;
    end
  end


  // ---------------------------------------------------------------------------
  // Reciprocals
  // ---------------------------------------------------------------------------
  assign recip_issue  = issue && op.kind == OP_RECIP;
  assign recip_busy   = |recip_pending;
  assign recip_bypass = recip_valid && recip_index[5] == op.recip;

  // Pivots below RECIP_MIN are raised to it, which keeps every shift positive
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
    else recip_pending <= {recip_pending[5:0], recip_issue};
  end

  always_ff @(posedge clk) begin
    recip_index[0] <= op.recip;
    for (int s = 1; s < 7; s++) recip_index[s] <= recip_index[s-1];
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready       <= '0;
      recip_ready <= '0;
    end else if (load) begin
      ready       <= '1;
      ready[L10]  <= 1'b0;
      ready[L20]  <= 1'b0;
      ready[L21]  <= 1'b0;
      ready[L30]  <= 1'b0;
      ready[L31]  <= 1'b0;
      ready[L32]  <= 1'b0;
      ready[U0]   <= 1'b0;
      ready[U1]   <= 1'b0;
      ready[U2]   <= 1'b0;
      ready[U3]   <= 1'b0;
      recip_ready <= '0;
    end else begin
      // A new write of the same register, issued this cycle, wins
      if (write_back) ready[written_dst] <= 1'b1;
      if (mac_issue) ready[op.dst] <= 1'b0;
      if (recip_valid) recip_ready[recip_index[5]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      regs[R_ZERO] <= '0;
      for (int e = 0; e < GRAM_ENTRIES; e++) begin
        regs[e+1].re <= narrow(entry_q[e].re, norm_shift);
        regs[e+1].im <= narrow(entry_q[e].im, norm_shift);
      end
      for (int r = 15; r < REGS; r++) regs[r] <= '0;
    end else if (write_back) begin
      regs[written_dst] <= written;
    end
    if (recip_valid) begin
      recip_mant[recip_index[5]] <= recip_out_mant;
      recip_exp[recip_index[5]]  <= recip_out_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // Results in Q.20 leave rounded to the output's Q.16
  localparam int RESULT_FRAC = 20;

  function automatic logic signed [PBAR_W-1:0] to_pbar(input logic signed [REG_W-1:0] value);
    logic signed [REG_W-1:0] rounded;
    rounded = (value + REG_W'(1 << (RESULT_FRAC - PBAR_FRAC - 1))) >>> (RESULT_FRAC - PBAR_FRAC);
    if (rounded > REG_W'((1 << (PBAR_W - 1)) - 1)) return PBAR_W'((1 << (PBAR_W - 1)) - 1);
    if (rounded < -REG_W'(1 << (PBAR_W - 1))) return PBAR_W'(-(1 << (PBAR_W - 1)));
    return PBAR_W'(rounded);
  endfunction

  always_comb begin
    pbar       = '0;
    pbar[2].re = PBAR_W'(1 << PBAR_FRAC);
    if (qhalf == 2'd1) begin
      pbar[1].re = to_pbar(regs[U0].re);
      pbar[1].im = to_pbar(regs[U0].im);
      pbar[3].re = to_pbar(regs[U1].re);
      pbar[3].im = to_pbar(regs[U1].im);
    end else if (qhalf == 2'd2) begin
      pbar[0].re = to_pbar(regs[U0].re);
      pbar[0].im = to_pbar(regs[U0].im);
      pbar[1].re = to_pbar(regs[U1].re);
      pbar[1].im = to_pbar(regs[U1].im);
      pbar[3].re = to_pbar(regs[U2].re);
      pbar[3].im = to_pbar(regs[U2].im);
      pbar[4].re = to_pbar(regs[U3].re);
      pbar[4].im = to_pbar(regs[U3].im);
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

  a_issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> pc == $past(pc) + 1'b1);

  a_positive_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_issue && op.scale |-> issue_exp > 6'(op.offset));

  a_recip_order :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> recip_pending[5]);
  // verilator lint_on SYNCASYNCNET

endmodule
