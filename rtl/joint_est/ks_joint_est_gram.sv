// =============================================================================
// ks_joint_est_gram.sv
// Gram sums, channel taps and channel transform feed
// =============================================================================
module ks_joint_est_gram
  import ks_joint_est_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic  [       3:0] log2n,
  input logic  [       2:0] wlog,
  input logic  [       1:0] qhalf,
  input logic  [ TAP_W-1:0] taps,
  input logic  [      15:0] pilot_residues,
  input logic               start_span,
  input logic               start_gram,
  input logic               start_taps,
  input logic               start_channel,
  input pbar_t [SLOT_W+1:0] pbar,

  // Window start, valid from start_gram or start_taps on
  input logic signed [START_W-1:0] window_start,

  // Projection workspace
  output logic     [ENGINE_LANES-1:0]                rd_en,
  output logic     [ENGINE_LANES-1:0][WS_BANK_W-1:0] rd_bank,
  output logic     [ENGINE_LANES-1:0][WS_ADDR_W-1:0] rd_addr,
  input  v_lanes_t                                   rd_data,
  output logic     [ENGINE_LANES-1:0]                wr_en,
  output logic     [ENGINE_LANES-1:0][WS_BANK_W-1:0] wr_bank,
  output logic     [ENGINE_LANES-1:0][WS_ADDR_W-1:0] wr_addr,
  output v_lanes_t                                   wr_data,

  // Groups outside the workspace span
  output logic                    edge_rd_en,
  output logic       [SLOT_W-1:0] edge_rd_slot,
  output edge_side_e              edge_rd_side,
  input  v_lanes_t                edge_data,

  // Tap powers of the centre component over the span and the noise taps
  output logic                                             span_valid,
  output logic                                             span_noise,
  output logic signed [SPAN_INDEX_W-1:0]                   span_group,
  output logic        [ENGINE_LANES-1:0][SPAN_POWER_W-1:0] span_power,

  // Shared multipliers
  output logic                      mul_valid,
  output logic signed [MUL_A_W-1:0] mul_a_re  [ENGINE_LANES],
  output logic signed [MUL_A_W-1:0] mul_a_im  [ENGINE_LANES],
  output logic signed [MUL_B_W-1:0] mul_b_re  [ENGINE_LANES],
  output logic signed [MUL_B_W-1:0] mul_b_im  [ENGINE_LANES],
  output logic                      mul_turn,
  output logic                      turn_valid,
  output logic        [        8:0] turn_angle[ENGINE_LANES],
  input  logic signed [MUL_P_W-1:0] mul_re    [ENGINE_LANES],
  input  logic signed [MUL_P_W-1:0] mul_im    [ENGINE_LANES],

  // Engine input
  output logic      out_valid,
  output job_tag_t  out_tag,
  output in_lanes_t out_data,

  output t_cplx_t [GRAM_ENTRIES-1:0] gram,
  output logic    [         E_W-1:0] energy,
  output logic                       gram_done,
  output logic                       taps_done,
  output logic                       energy_done,
  output logic                       busy
);

  localparam int L = ENGINE_LANES;
  localparam int A_W = V_W + 1;
  localparam int P_W = A_W + PBAR_W + 1;
  localparam int TREE_W = P_W + LANE_BITS;

  typedef enum logic [2:0] {
    MODE_GRAM    = 3'd0,
    MODE_TAPS    = 3'd1,
    MODE_CHANNEL = 3'd2,
    MODE_ENERGY  = 3'd3,
    MODE_SPAN    = 3'd4
  } mode_e;

  // ---------------------------------------------------------------------------
  // Gram read order
  // ---------------------------------------------------------------------------
  // Entries 0 to 9 are the lower triangle of the off-centre block in row
  // order, 10 to 13 the centre column. Q = 2 uses entries 0, 1, 2, 10, 11.
  // Each read of a group of taps gives the row of one entry, and the column
  // is held from an earlier read of the same group. The entries are taken
  // column by column, so one column is held at a time. A read that starts a
  // column loads it, and the diagonal entry then uses the read twice.
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [GRAM_INDEX_W-1:0] entry;
    logic                    load;
    logic                    product;
  } gram_read_t;

  function automatic gram_read_t gram_read(input logic [1:0] half,
                                           input logic [GRAM_INDEX_W-1:0] index);
    if (half == 2'd1) begin
      case (index)
        4'd0:    return '{slot: 3'd2, entry: 4'd0, load: 1'b1, product: 1'b0};
        4'd1:    return '{slot: 3'd1, entry: 4'd10, load: 1'b0, product: 1'b1};
        4'd2:    return '{slot: 3'd3, entry: 4'd11, load: 1'b0, product: 1'b1};
        4'd3:    return '{slot: 3'd1, entry: 4'd0, load: 1'b1, product: 1'b1};
        4'd4:    return '{slot: 3'd3, entry: 4'd1, load: 1'b0, product: 1'b1};
        default: return '{slot: 3'd3, entry: 4'd2, load: 1'b1, product: 1'b1};
      endcase
    end
    case (index)
      4'd0:    return '{slot: 3'd2, entry: 4'd0, load: 1'b1, product: 1'b0};
      4'd1:    return '{slot: 3'd0, entry: 4'd10, load: 1'b0, product: 1'b1};
      4'd2:    return '{slot: 3'd1, entry: 4'd11, load: 1'b0, product: 1'b1};
      4'd3:    return '{slot: 3'd3, entry: 4'd12, load: 1'b0, product: 1'b1};
      4'd4:    return '{slot: 3'd4, entry: 4'd13, load: 1'b0, product: 1'b1};
      4'd5:    return '{slot: 3'd0, entry: 4'd0, load: 1'b1, product: 1'b1};
      4'd6:    return '{slot: 3'd1, entry: 4'd1, load: 1'b0, product: 1'b1};
      4'd7:    return '{slot: 3'd3, entry: 4'd3, load: 1'b0, product: 1'b1};
      4'd8:    return '{slot: 3'd4, entry: 4'd6, load: 1'b0, product: 1'b1};
      4'd9:    return '{slot: 3'd1, entry: 4'd2, load: 1'b1, product: 1'b1};
      4'd10:   return '{slot: 3'd3, entry: 4'd4, load: 1'b0, product: 1'b1};
      4'd11:   return '{slot: 3'd4, entry: 4'd7, load: 1'b0, product: 1'b1};
      4'd12:   return '{slot: 3'd3, entry: 4'd5, load: 1'b1, product: 1'b1};
      4'd13:   return '{slot: 3'd4, entry: 4'd8, load: 1'b0, product: 1'b1};
      default: return '{slot: 3'd4, entry: 4'd9, load: 1'b1, product: 1'b1};
    endcase
  endfunction

  // Slots and entries past the last one never occur. The clamps keep every
  // array read in range for synthesis.
  function automatic logic [SLOT_W-1:0] in_slots(input logic [SLOT_W-1:0] value);
    return value > SLOT_W'(SLOT_W + 1) ? SLOT_W'(SLOT_W + 1) : value;
  endfunction

  function automatic logic [GRAM_INDEX_W-1:0] in_entries(input logic [GRAM_INDEX_W-1:0] value);
    return value > GRAM_INDEX_W'(GRAM_ENTRIES - 1) ? GRAM_INDEX_W'(GRAM_ENTRIES - 1) : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Window on the keys
  // ---------------------------------------------------------------------------
  // Tap t of the window is kept under key t mod W. Key group g holds keys 16 g
  // to 16 g + 15, and every key of the window lies in one group, so the Gram
  // sums, taps and tap energy visit the key groups that hold the window, once
  // each. A key whose tap lies before tap 0 or past tap W - 1 takes it from the
  // edge store.
  typedef struct packed {
    logic held;
    logic left;
    logic right;
    logic signed [8:0] tap;
  } key_t;

  logic        [7:0] window_size;
  logic        [3:0] word_mask;
  logic signed [9:0] window_last;
  logic signed [5:0] first_group;
  logic signed [5:0] last_group;
  logic        [4:0] key_groups;
  logic        [2:0] last_word;

  assign window_size = 8'(1 << wlog);
  assign word_mask = 4'((1 << (4'(wlog) - 4'(LANE_BITS))) - 1);
  assign window_last = 10'(window_start) + 10'(taps) - 10'sd1;
  assign first_group = 6'(window_start >>> LANE_BITS);
  assign last_group = 6'(window_last >>> LANE_BITS);
  assign key_groups  = 5'(last_group - first_group) + 5'd1 > 5'(word_mask) + 5'd1
                       ? 5'(word_mask) + 5'd1 : 5'(last_group - first_group) + 5'd1;
  assign last_word = word_of(first_group, word_mask, 5'(key_groups - 5'd1));

  function automatic logic [2:0] word_of(input logic signed [5:0] first, input logic [3:0] mask,
                                         input logic [4:0] visit);
    return 3'(4'(first + 6'(visit)) & mask);
  endfunction

  function automatic key_t key_of(input logic [6:0] key);
    logic [7:0] offset;
    key_t       info;
    offset     = (8'(key) - 8'(window_start)) & (window_size - 8'd1);
    info.held  = offset < 8'(taps);
    info.tap   = 9'(window_start) + 9'(offset);
    info.left  = info.held && info.tap < 0;
    info.right = info.held && info.tap >= 9'(window_size);
    return info;
  endfunction

  // The span runs from tap -16 to tap L' + 15 in groups -1 to (L' + 15) / 16,
  // and the noise groups follow
  logic [4:0] span_groups;
  logic [4:0] span_reads;
  logic       noise_two;

  assign span_groups = 5'((9'(taps) + 9'(ENGINE_LANES - 1)) >> LANE_BITS) + 5'd2;
  assign noise_two   = two_noise_groups(log2n);
  assign span_reads  = span_groups + (noise_two ? 5'd2 : 5'd1);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  mode_e                    mode;
  logic                     running;
  logic  [             4:0] group;
  logic  [GRAM_INDEX_W-1:0] cycle;
  logic  [      SLOT_W-1:0] slot;
  logic  [     CLASS_W-1:0] job;
  logic  [      STEP_W-1:0] step;

  logic  [      SLOT_W-1:0] first_slot;
  logic  [      SLOT_W-1:0] last_slot;
  logic  [GRAM_INDEX_W-1:0] last_cycle;
  logic  [             4:0] gram_groups;
  logic  [             4:0] tap_groups;
  logic  [     CLASS_W-1:0] last_job;
  logic  [      STEP_W-1:0] last_step;
  logic  [             3:0] class_bits;
  logic  [             2:0] size_log;
  logic  [      STEP_W-1:0] step_mask;

  // A 128-tap window runs each class twice on the 64-point engine, taps 0 to
  // 63 as steps 0 to 3 and taps 64 to 127 as steps 4 to 7
  assign size_log    = wlog > 3'd6 ? 3'd6 : wlog;
  assign step_mask   = STEP_W'((1 << (4'(size_log) - 4'(LANE_BITS))) - 1);
  assign first_slot  = SLOT_W'(2) - SLOT_W'(qhalf);
  assign last_slot   = SLOT_W'(2) + SLOT_W'(qhalf);
  assign last_cycle  = qhalf == 2'd2 ? GRAM_INDEX_W'(GRAM_ENTRIES) : GRAM_INDEX_W'(5);
  assign gram_groups = key_groups;
  assign tap_groups  = key_groups;
  assign class_bits  = log2n - 4'(size_log);
  assign last_job    = CLASS_W'((1 << class_bits) - 1);
  assign last_step   = STEP_W'((1 << (4'(wlog) - 4'(LANE_BITS))) - 1);

  logic gram_issue;
  logic energy_issue;
  logic tap_issue;
  logic channel_issue;

  // ---------------------------------------------------------------------------
  // Channel pass order
  // ---------------------------------------------------------------------------
  // The classes that hold pilots run first, so their coefficients drain
  // while the other classes are transformed. The taps are the same for every
  // class, so the order is free.
  localparam int CLASSES = 16;

  logic [CLASSES-1:0] class_in_use;
  logic [CLASSES-1:0] class_pilots;
  logic [CLASSES-1:0] class_left;
  logic [CLASSES-1:0] class_left_next;
  logic [CLASS_W-1:0] class_now;
  logic [CLASS_W-1:0] class_next;

  // Residue j of 16 lies in class j mod D
  always_comb begin
    for (int d = 0; d < CLASSES; d++) begin
      class_in_use[d] = d <= int'(last_job);
      class_pilots[d] = 1'b0;
      for (int j = 0; j < CLASSES; j++) begin
        if ((j & int'(last_job)) == d && pilot_residues[j]) class_pilots[d] = 1'b1;
      end
    end
  end

  function automatic logic [CLASS_W-1:0] lowest(input logic [CLASSES-1:0] set);
    logic [CLASS_W-1:0] index;
    index = '0;
    for (int d = CLASSES - 1; d >= 0; d--) begin
      if (set[d]) index = CLASS_W'(d);
    end
    return index;
  endfunction

  always_comb begin
    logic [CLASSES-1:0] pool;
    pool = start_channel ? class_in_use : class_left;
    class_next = |(pool & class_pilots) ? lowest(pool & class_pilots) : lowest(pool);
    class_left_next = pool & ~(CLASSES'(1) << class_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_now  <= '0;
      class_left <= '0;
    end else if (start_channel || (channel_issue && step == last_step && job != last_job)) begin
      class_now  <= class_next;
      class_left <= class_left_next;
    end
  end

  // Period p loads group p and multiplies group p - 1
  logic  span_issue;
  mode_e start_mode;

  always_comb begin
    if (start_span) start_mode = MODE_SPAN;
    else if (start_gram) start_mode = MODE_GRAM;
    else if (start_taps) start_mode = MODE_TAPS;
    else start_mode = MODE_CHANNEL;
  end

  assign gram_issue = running && mode == MODE_GRAM;
  assign tap_issue = running && mode == MODE_TAPS;
  assign channel_issue = running && mode == MODE_CHANNEL;
  assign energy_issue = running && mode == MODE_ENERGY;
  assign span_issue = running && mode == MODE_SPAN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode    <= MODE_GRAM;
      running <= 1'b0;
      group   <= '0;
      cycle   <= '0;
      slot    <= '0;
      job     <= '0;
      step    <= '0;
    end else if (start_span || start_gram || start_taps || start_channel) begin
      mode    <= start_mode;
      running <= 1'b1;
      group   <= '0;
      cycle   <= '0;
      slot    <= first_slot;
      job     <= '0;
      step    <= '0;
    end else if (running) begin
      case (mode)
        MODE_GRAM: begin
          cycle <= cycle + 1'b1;
          if (cycle == last_cycle) begin
            cycle <= '0;
            group <= group + 1'b1;
            if (group == gram_groups - 1'b1) running <= 1'b0;
          end
        end
        MODE_TAPS: begin
          slot <= slot + 1'b1;
          if (slot == last_slot) begin
            slot  <= first_slot;
            group <= group + 1'b1;
            if (group == tap_groups - 1'b1) running <= 1'b0;
          end
        end
        // The tap energy follows the channel pass on the same multipliers
        MODE_CHANNEL: begin
          step <= step + 1'b1;
          if (step == last_step) begin
            step <= '0;
            job  <= job + 1'b1;
            if (job == last_job) begin
              mode  <= MODE_ENERGY;
              group <= '0;
            end
          end
        end
        MODE_SPAN: begin
          group <= group + 1'b1;
          if (group == span_reads - 1'b1) running <= 1'b0;
        end
        default: begin
          group <= group + 1'b1;
          if (group == tap_groups - 1'b1) running <= 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Workspace reads
  // ---------------------------------------------------------------------------
  gram_read_t               gram_now;
  logic        [SLOT_W-1:0] read_slot;
  logic        [       6:0] read_tap   [L];
  logic        [       2:0] read_word;
  key_t                     read_key   [L];
  logic        [     L-1:0] read_held;
  logic        [     L-1:0] read_edge;
  edge_side_e               read_side;
  logic signed [       5:0] span_index;
  logic                     span_base;

  assign gram_now = gram_read(qhalf, cycle);
  assign read_slot = mode == MODE_GRAM ? gram_now.slot : mode == MODE_TAPS ? slot : SLOT_W'(TAP_SLOT);
  assign read_word = mode == MODE_SPAN ? 3'(span_index) : word_of(first_group, word_mask, group);

  // Span reads: group -1 and group W/16 come from the edge store, the others
  // from the workspace, then the noise groups
  assign span_index = 6'(group) - 6'sd1;
  assign span_base = group < span_groups && span_index >= 0 && span_index <= 6'(word_mask);

  always_comb begin
    read_side = read_word == '0 ? EDGE_RIGHT : EDGE_LEFT;
    if (mode == MODE_SPAN) begin
      if (group >= span_groups) read_side = group == span_groups ? EDGE_NOISE : EDGE_NOISE_HIGH;
      else read_side = span_index < 0 ? EDGE_LEFT : EDGE_RIGHT;
    end
  end

  always_comb begin
    for (int l = 0; l < L; l++) begin
      if (mode == MODE_CHANNEL)
        read_tap[l] = {step[2], 6'(reverse_bits({1'b0, step & step_mask, 4'(l)}, 4'(size_log)))};
      else read_tap[l] = {read_word, 4'(l)};
      read_key[l]  = key_of(read_tap[l]);
      read_held[l] = read_key[l].held;
      read_edge[l] = (gram_issue || tap_issue) && (read_key[l].left || read_key[l].right);
      if (span_issue) begin
        read_held[l] = 1'b1;
        read_edge[l] = !span_base;
      end
      rd_en[l]   = gram_issue | tap_issue | channel_issue | energy_issue | (span_issue & span_base);
      rd_bank[l] = ws_bank_of({2'b0, read_tap[l]});
      rd_addr[l] = {read_slot, read_tap[l][6:4]};
    end
  end

  assign edge_rd_en   = |read_edge;
  assign edge_rd_slot = read_slot;
  assign edge_rd_side = read_side;

  // Read-side tags
  logic                           gram_q;
  logic                           tap_q;
  logic                           channel_q;
  logic        [      SLOT_W-1:0] read_slot_q;
  logic        [GRAM_INDEX_W-1:0] gram_entry_q;
  logic                           gram_load_q;
  logic                           gram_product_q;
  logic                           gram_last_q;
  logic                           tap_first_q;
  logic                           tap_last_q;
  logic        [             3:0] group_q;
  logic                           energy_q;
  logic                           energy_last_q;
  job_tag_t                       channel_tag_q;
  logic                           span_q;
  logic        [           L-1:0] held_q;
  logic        [           L-1:0] edge_q;
  logic                           span_noise_q;
  logic signed [SPAN_INDEX_W-1:0] span_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_q    <= 1'b0;
      tap_q     <= 1'b0;
      channel_q <= 1'b0;
      energy_q  <= 1'b0;
      span_q    <= 1'b0;
    end else begin
      gram_q    <= gram_issue;
      energy_q  <= energy_issue;
      tap_q     <= tap_issue;
      channel_q <= channel_issue;
      span_q    <= span_issue;
    end
  end

  always_ff @(posedge clk) begin
    read_slot_q <= read_slot;
    gram_entry_q <= gram_now.entry;
    gram_load_q <= gram_now.load;
    gram_product_q <= gram_now.product;
    gram_last_q <= group == gram_groups - 1'b1 && cycle == last_cycle;
    energy_last_q <= group == tap_groups - 1'b1;
    tap_first_q <= slot == first_slot;
    tap_last_q <= slot == last_slot;
    group_q <= 4'(read_word);
    held_q <= read_held;
    edge_q <= read_edge;
    span_noise_q <= group >= span_groups;
    span_group_q <= SPAN_INDEX_W'(group >= span_groups ? 6'(group - span_groups) : span_index);
    channel_tag_q <= '{
      hpass: 1'b1,
      slot: SLOT_W'(TAP_SLOT),
      cls: class_now,
      first: job == '0,
      last: job == last_job,
      step: step
    };
  end

  // ---------------------------------------------------------------------------
  // Held column
  // ---------------------------------------------------------------------------
  v_lanes_t column_q;
  v_lanes_t row_data;

  // Lanes whose tap lies outside the workspace span take the edge store's
  // value, which is registered and ready early, ahead of the late read data
  always_comb begin
    for (int l = 0; l < L; l++) row_data[l] = edge_q[l] ? edge_data[l] : rd_data[l];
  end

  always_ff @(posedge clk) begin
    if (gram_q && gram_load_q) column_q <= row_data;
  end

  // ---------------------------------------------------------------------------
  // Multiplier operands
  // ---------------------------------------------------------------------------

  logic                           op_valid;
  logic signed [         A_W-1:0] op_a_re  [L];
  logic signed [         A_W-1:0] op_a_im  [L];
  logic signed [      PBAR_W-1:0] op_b_re  [L];
  logic signed [      PBAR_W-1:0] op_b_im  [L];
  logic        [GRAM_INDEX_W-1:0] op_entry;
  logic                           op_last;

  // The channel pass twiddles come from the combining's tables, which take
  // the angle in the cycle of the read
  assign turn_valid = channel_issue;

  // The turn takes the tap's own index, which may lie before tap 0 or past
  // tap W - 1, carried modulo 512
  always_comb begin
    for (int l = 0; l < L; l++)
    turn_angle[l] = 9'((9'(class_now) * read_key[l].tap) << (4'd9 - log2n));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) op_valid <= 1'b0;
    else op_valid <= (gram_q & gram_product_q) | tap_q | channel_q | energy_q | span_q;
  end

  // Lanes past the window multiply zero
  always_ff @(posedge clk) begin
    op_entry <= gram_entry_q;
    op_last  <= energy_q ? energy_last_q : gram_last_q;
    for (int l = 0; l < L; l++) begin
      if (gram_q) begin
        v_cplx_t row;
        v_cplx_t column;
        row    = row_data[l];
        column = gram_load_q ? row_data[l] : column_q[l];
        if (held_q[l]) begin
          op_a_re[l] <= A_W'(row.re);
          op_a_im[l] <= -A_W'(row.im);
          op_b_re[l] <= PBAR_W'(column.re);
          op_b_im[l] <= PBAR_W'(column.im);
        end else begin
          op_a_re[l] <= '0;
          op_a_im[l] <= '0;
          op_b_re[l] <= '0;
          op_b_im[l] <= '0;
        end
      end else if (energy_q || span_q) begin
        op_a_re[l] <= A_W'(row_data[l].re);
        op_a_im[l] <= A_W'(row_data[l].im);
        op_b_re[l] <= PBAR_W'(row_data[l].re);
        op_b_im[l] <= -PBAR_W'(row_data[l].im);
      end else if (tap_q) begin
        op_a_re[l] <= A_W'(row_data[l].re);
        op_a_im[l] <= A_W'(row_data[l].im);
        op_b_re[l] <= pbar[in_slots(read_slot_q)].re;
        op_b_im[l] <= pbar[in_slots(read_slot_q)].im;
      end else begin
        // Keys outside the window hold projections or older taps and count
        // as zero
        if (held_q[l]) begin
          op_a_re[l] <= A_W'(rd_data[l].re);
          op_a_im[l] <= -A_W'(rd_data[l].im);
        end else begin
          op_a_re[l] <= '0;
          op_a_im[l] <= '0;
        end
        op_b_re[l] <= '0;
        op_b_im[l] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multipliers
  // ---------------------------------------------------------------------------
  // The products are those of the combining's multipliers, which are idle
  // once the projections are complete. Every product fits in P_W bits.
  logic signed [P_W-1:0] prod_re[L];
  logic signed [P_W-1:0] prod_im[L];

  assign mul_valid = op_valid;

  always_comb begin
    for (int l = 0; l < L; l++) begin
      mul_a_re[l] = MUL_A_W'(op_a_re[l]);
      mul_a_im[l] = MUL_A_W'(op_a_im[l]);
      mul_b_re[l] = MUL_B_W'(op_b_re[l]);
      mul_b_im[l] = MUL_B_W'(op_b_im[l]);
      prod_re[l]  = P_W'(mul_re[l]);
      prod_im[l]  = P_W'(mul_im[l]);
    end
  end

  // Side information beside the multiplier
  localparam int SIDE = CMUL_LATENCY;

  logic        [        SIDE-1:0] side_gram;
  logic        [        SIDE-1:0] side_tap;
  logic        [        SIDE-1:0] side_channel;
  logic        [        SIDE-1:0] side_energy;
  logic        [        SIDE-1:0] side_span;
  logic        [        SIDE-1:0] side_noise;
  logic signed [SPAN_INDEX_W-1:0] side_index   [SIDE];
  logic                           op_span;
  logic                           op_noise;
  logic signed [SPAN_INDEX_W-1:0] op_index;
  logic        [GRAM_INDEX_W-1:0] side_entry   [SIDE];
  logic        [        SIDE-1:0] side_last;
  logic        [        SIDE-1:0] side_first;
  logic        [        SIDE-1:0] side_final;
  logic        [             3:0] side_group   [SIDE];
  job_tag_t                       side_tag     [SIDE];
  logic                           op_gram;
  logic                           op_tap;
  logic                           op_channel;
  logic                           op_energy;
  logic                           op_first;
  logic                           op_final;
  logic        [             3:0] op_group;
  job_tag_t                       op_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_gram      <= 1'b0;
      op_tap       <= 1'b0;
      op_channel   <= 1'b0;
      op_energy    <= 1'b0;
      side_gram    <= '0;
      side_tap     <= '0;
      side_channel <= '0;
      side_energy  <= '0;
      op_span      <= 1'b0;
      side_span    <= '0;
    end else begin
      op_gram      <= gram_q & gram_product_q;
      op_tap       <= tap_q;
      op_channel   <= channel_q;
      op_energy    <= energy_q;
      op_span      <= span_q;
      side_gram    <= {side_gram[SIDE-2:0], op_gram};
      side_tap     <= {side_tap[SIDE-2:0], op_tap};
      side_channel <= {side_channel[SIDE-2:0], op_channel};
      side_energy  <= {side_energy[SIDE-2:0], op_energy};
      side_span    <= {side_span[SIDE-2:0], op_span};
    end
  end

  assign mul_turn = op_channel;

  always_ff @(posedge clk) begin
    op_first <= tap_first_q;
    op_final <= tap_last_q;
    op_group <= group_q;
    op_tag <= channel_tag_q;
    op_noise <= span_noise_q;
    op_index <= span_group_q;
    side_noise <= {side_noise[SIDE-2:0], op_noise};
    side_index[0] <= op_index;
    for (int s = 1; s < SIDE; s++) side_index[s] <= side_index[s-1];
    side_entry[0] <= op_entry;
    side_last[0]  <= op_last;
    side_first[0] <= op_first;
    side_final[0] <= op_final;
    side_group[0] <= op_group;
    side_tag[0]   <= op_tag;
    for (int s = 1; s < SIDE; s++) begin
      side_entry[s] <= side_entry[s-1];
      side_last[s]  <= side_last[s-1];
      side_first[s] <= side_first[s-1];
      side_final[s] <= side_final[s-1];
      side_group[s] <= side_group[s-1];
      side_tag[s]   <= side_tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Gram sums
  // ---------------------------------------------------------------------------
  // Adder tree over the lanes, one level a cycle
  localparam int TREE_LEVELS = LANE_BITS;

  logic signed [TREE_W-1:0] level_re[TREE_LEVELS][L/2];
  logic signed [TREE_W-1:0] level_im[TREE_LEVELS][L/2];
  logic signed [   T_W-1:0] total_re;
  logic signed [   T_W-1:0] total_im;
  logic [TREE_LEVELS-1:0] tree_valid;
  logic [GRAM_INDEX_W-1:0] tree_entry[TREE_LEVELS];
  logic [TREE_LEVELS-1:0] tree_last;
  logic [TREE_LEVELS-1:0] tree_energy;

  // The tap energy, h conj(h), takes the same tree as the Gram sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid  <= '0;
      tree_energy <= '0;
    end else begin
      tree_valid  <= {tree_valid[TREE_LEVELS-2:0], side_gram[SIDE-1] | side_energy[SIDE-1]};
      tree_energy <= {tree_energy[TREE_LEVELS-2:0], side_energy[SIDE-1]};
    end
  end

  always_ff @(posedge clk) begin
    tree_entry[0] <= side_entry[SIDE-1];
    for (int v = 1; v < TREE_LEVELS; v++) tree_entry[v] <= tree_entry[v-1];
    tree_last <= {tree_last[TREE_LEVELS-2:0], side_last[SIDE-1]};
    for (int i = 0; i < L / 2; i++) begin
      level_re[0][i] <= TREE_W'(prod_re[2*i]) + TREE_W'(prod_re[2*i+1]);
      level_im[0][i] <= TREE_W'(prod_im[2*i]) + TREE_W'(prod_im[2*i+1]);
    end
    for (int v = 1; v < TREE_LEVELS; v++) begin
      for (int i = 0; i < (L >> (v + 1)); i++) begin
        level_re[v][i] <= level_re[v-1][2*i] + level_re[v-1][2*i+1];
        level_im[v][i] <= level_im[v-1][2*i] + level_im[v-1][2*i+1];
      end
    end
  end

  assign total_re = T_W'(level_re[TREE_LEVELS-1][0]);
  assign total_im = T_W'(level_im[TREE_LEVELS-1][0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram      <= '0;
      gram_done <= 1'b0;
    end else begin
      gram_done <= tree_valid[TREE_LEVELS-1] & ~tree_energy[TREE_LEVELS-1] & tree_last[TREE_LEVELS-1];
      if (start_gram) begin
        gram <= '0;
      end else if (tree_valid[TREE_LEVELS-1] && !tree_energy[TREE_LEVELS-1]) begin
        gram[in_entries(
          tree_entry[TREE_LEVELS-1]
        )].re <= gram[in_entries(
          tree_entry[TREE_LEVELS-1]
        )].re + total_re;
        gram[in_entries(
          tree_entry[TREE_LEVELS-1]
        )].im <= gram[in_entries(
          tree_entry[TREE_LEVELS-1]
        )].im + total_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel taps
  // ---------------------------------------------------------------------------
  localparam int ACC_W = P_W + 3;

  logic signed [ACC_W-1:0] tap_acc_re        [L];
  logic signed [ACC_W-1:0] tap_acc_im        [L];
  logic signed [ACC_W-1:0] tap_sum_re        [L];
  logic signed [ACC_W-1:0] tap_sum_im        [L];
  logic                    tap_sum_q;
  logic        [      3:0] tap_group_q;
  logic                    tap_write_q;
  logic        [      3:0] tap_write_group_q;
  v_lanes_t                tap_value_q;

  always_comb begin
    for (int l = 0; l < L; l++) begin
      tap_sum_re[l] = (side_first[SIDE-1] ? '0 : tap_acc_re[l]) + ACC_W'(prod_re[l]);
      tap_sum_im[l] = (side_first[SIDE-1] ? '0 : tap_acc_im[l]) + ACC_W'(prod_im[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_sum_q   <= 1'b0;
      tap_write_q <= 1'b0;
    end else begin
      tap_sum_q   <= side_tap[SIDE-1] & side_final[SIDE-1];
      tap_write_q <= tap_sum_q;
    end
  end

  always_ff @(posedge clk) begin
    if (side_tap[SIDE-1]) begin
      tap_acc_re  <= tap_sum_re;
      tap_acc_im  <= tap_sum_im;
      tap_group_q <= side_group[SIDE-1];
    end
  end

  function automatic logic signed [V_W-1:0] round_tap(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] rounded;
    rounded = (value + ACC_W'(1 << (PBAR_FRAC - 1))) >>> PBAR_FRAC;
    if (rounded > ACC_W'((1 << (V_W - 1)) - 1)) return V_W'((1 << (V_W - 1)) - 1);
    if (rounded < -ACC_W'(1 << (V_W - 1))) return V_W'(-(1 << (V_W - 1)));
    return V_W'(rounded);
  endfunction

  // Taps past the window are written as zero
  always_ff @(posedge clk) begin
    if (tap_sum_q) begin
      tap_write_group_q <= tap_group_q;
      for (int l = 0; l < L; l++) begin
        if (key_of({tap_group_q[2:0], 4'(l)}).held) begin
          tap_value_q[l].re <= round_tap(tap_acc_re[l]);
          tap_value_q[l].im <= round_tap(tap_acc_im[l]);
        end else begin
          tap_value_q[l] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < L; l++) begin
      wr_en[l]   = tap_write_q;
      wr_bank[l] = ws_bank_of({1'b0, tap_write_group_q, 4'(l)});
      wr_addr[l] = {3'(TAP_SLOT), tap_write_group_q[2:0]};
    end
  end

  assign wr_data = tap_value_q;

  // ---------------------------------------------------------------------------
  // Tap energy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_done   <= 1'b0;
      energy      <= '0;
      energy_done <= 1'b0;
    end else begin
      taps_done <= tap_write_q && tap_write_group_q == 4'(last_word);
      energy_done <= tree_valid[TREE_LEVELS-1] & tree_energy[TREE_LEVELS-1] & tree_last[TREE_LEVELS-1];
      if (start_taps) energy <= '0;
      else if (tree_valid[TREE_LEVELS-1] && tree_energy[TREE_LEVELS-1])
        energy <= energy + E_W'(total_re);
    end
  end

  // ---------------------------------------------------------------------------
  // Channel transform input
  // ---------------------------------------------------------------------------
  function automatic logic signed [IN_W-1:0] round_turn(input logic signed [P_W-1:0] value);
    logic signed [P_W-1:0] rounded;
    rounded = (value + P_W'(1 << (TW_FRAC - 1))) >>> TW_FRAC;
    if (rounded > P_W'((1 << (IN_W - 1)) - 1)) return IN_W'((1 << (IN_W - 1)) - 1);
    if (rounded < -P_W'(1 << (IN_W - 1))) return IN_W'(-(1 << (IN_W - 1)));
    return IN_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= side_channel[SIDE-1];
  end

  always_ff @(posedge clk) begin
    if (side_channel[SIDE-1]) begin
      out_tag <= side_tag[SIDE-1];
      for (int l = 0; l < L; l++) begin
        out_data[l].re <= round_turn(prod_re[l]);
        out_data[l].im <= round_turn(prod_im[l]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Span powers
  // ---------------------------------------------------------------------------
  assign span_valid = side_span[SIDE-1];
  assign span_noise = side_noise[SIDE-1];
  assign span_group = side_index[SIDE-1];

  always_comb begin
    for (int l = 0; l < L; l++) span_power[l] = SPAN_POWER_W'(prod_re[l]);
  end

  assign busy = running | gram_q | tap_q | channel_q | energy_q | span_q | op_valid | (|side_gram)
              | (|side_tap) | (|side_channel) | (|tree_valid) | (|side_energy) | (|side_span)
              | tap_sum_q | tap_write_q | out_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {start_span, start_gram, start_taps, start_channel}
  ));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_span || start_gram || start_taps || start_channel |-> !busy);

  a_start_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_gram || start_taps |-> int'(window_start) >= -int'(WINDOW_GUARD) && int'(window_start) <= int'(WINDOW_GUARD));

  a_span_power_real :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_valid |-> prod_im[0] == '0 && !prod_re[0][P_W-1]);

  a_gram_only_with_components :
  assert property (@(posedge clk) disable iff (!rst_n) start_gram |-> qhalf != 2'd0);

  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_gram || start_taps |-> taps != '0 && 9'(taps) <= 9'(1 << wlog));
  // verilator lint_on SYNCASYNCNET

endmodule
