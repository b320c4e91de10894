// =============================================================================
// ks_pn_eq_store_props.sv
// Slot and pilot-entry ownership in the equalizer
// =============================================================================
// Each property is written twice. The proofs read the FORMAL form, a clocked
// assertion of one expression over the checker's own history registers. The
// simulator reads the concurrent form.
module ks_pn_eq_store_props
  import ks_pkg::*;
  import ks_pn_eq_pkg::*;
#(
  parameter int unsigned LOG2N = 6
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     watch_pick,
  input logic                     fft_valid,
  input fft_beat_t                fft_beat,
  input logic                     avail_valid,
  input logic                     avail_ready,
  input sym_avail_t               avail,
  input logic                     release_valid,
  input logic       [ENTRY_W-1:0] release_entry,
  input logic                     traj_valid,
  input logic                     traj_ready,
  input logic                     admit,
  input logic       [ SLOT_W-1:0] admit_slot,
  input logic       [   SLOT_W:0] slots_used,
  input logic                     store_write_valid,
  input logic       [  ROW_W-1:0] store_write_base,
  input logic                     store_read_valid,
  input logic       [  ROW_W-1:0] store_read_base,
  input logic       [ SLOT_W-1:0] read_slot,
  input logic                     slot_release,
  input logic       [ SLOT_W-1:0] release_slot,
  input logic       [ SLOT_W-1:0] slot_index,
  input logic                     pilot_write_valid,
  input logic       [ENTRY_W-1:0] pilot_write_entry,
  input logic       [GROUP_W-1:0] pilot_write_group
);

  localparam int unsigned SLOTS = STORE_BINS >> LOG2N;
  localparam int unsigned BEATS = (1 << LOG2N) / LANES;
  localparam int unsigned BEATS_W = $clog2(BEATS + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] count_t;
  typedef logic [BEATS_W-1:0] beats_t;

  // Entry pointers carry one wrap bit, so differences count up to the ring
  typedef logic [ENTRY_W:0] ring_t;

  function automatic slot_t slot_add(slot_t slot, count_t count);
    logic [SLOT_W+1:0] sum;
    sum = (SLOT_W + 2)'(slot) + (SLOT_W + 2)'(count);
    return sum >= (SLOT_W + 2)'(SLOTS) ? slot_t'(sum - (SLOT_W + 2)'(SLOTS)) : slot_t'(sum);
  endfunction

  function automatic count_t slot_offset(slot_t slot, slot_t first);
    if (slot >= first) return count_t'(slot - first);
    return count_t'(SLOTS) - count_t'(first - slot);
  endfunction

  function automatic logic [ROW_W-1:0] slot_base(slot_t slot);
    return ROW_W'(slot) << (LOG2N - 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------------
  // The held slots run from oldest round the ring. The first of them, as many
  // as passing, have their trajectory, and the newest has taken written beats.
  slot_t  oldest;
  count_t held;
  count_t passing;
  beats_t written;
  slot_t  newest;
  slot_t  next_slot;
  slot_t  pass_slot;
  logic   traj_take;
  logic   newest_full;

  assign traj_take   = traj_valid && traj_ready;
  assign newest      = slot_add(oldest, held - 1'b1);
  assign next_slot   = slot_add(oldest, held);
  assign pass_slot   = slot_add(oldest, passing);
  assign newest_full = written == beats_t'(BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest  <= '0;
      held    <= '0;
      passing <= '0;
      written <= beats_t'(BEATS);
    end else begin
      held    <= held + count_t'(admit) - count_t'(slot_release);
      passing <= passing + count_t'(traj_take) - count_t'(slot_release);
      if (slot_release) oldest <= slot_add(oldest, 1);
      if (admit) written <= '0;
      else if (store_write_valid) written <= written + 1'b1;
    end
  end

  // Derived conditions
  logic   admit_held;
  logic   write_owned;
  logic   read_owned;
  logic   read_rows;
  count_t read_offset;

  assign admit_held  = held >= count_t'(SLOTS);
  assign write_owned = held != '0 && !newest_full && store_write_base == slot_base(newest);
  assign read_offset = slot_offset(read_slot, oldest);
  assign read_rows   = store_read_base == slot_base(read_slot);
  assign read_owned  = read_offset < passing && (read_slot != newest || newest_full) && read_rows;

  // ---------------------------------------------------------------------------
  // Pilot-entry ring
  // ---------------------------------------------------------------------------
  // Entries are allocated at admission, filled by the eight pilot rows,
  // offered on avail and released by the CPE, all in ring order.
  ring_t               alloc_ptr;
  ring_t               fill_ptr;
  ring_t               offer_ptr;
  ring_t               release_ptr;
  logic  [GROUP_W-1:0] fill_group;
  logic                avail_take;

  assign avail_take = avail_valid && avail_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr   <= '0;
      fill_ptr    <= '0;
      offer_ptr   <= '0;
      release_ptr <= '0;
      fill_group  <= '0;
    end else begin
      if (admit) alloc_ptr <= alloc_ptr + 1'b1;
      if (pilot_write_valid) begin
        fill_group <= fill_group + 1'b1;
        if (fill_group == GROUP_W'(PILOT_GROUPS - 1)) fill_ptr <= fill_ptr + 1'b1;
      end
      if (avail_take) offer_ptr <= offer_ptr + 1'b1;
      if (release_valid) release_ptr <= release_ptr + 1'b1;
    end
  end

  ring_t allocated;
  ring_t filled;
  ring_t offered;
  logic  entry_order;
  logic  entry_written;
  logic  avail_filled;

  assign allocated = alloc_ptr - release_ptr;
  assign filled = fill_ptr - release_ptr;
  assign offered = offer_ptr - release_ptr;

  assign entry_order   = offered <= filled && filled <= allocated &&
    allocated <= ring_t'(PILOT_SYMBOLS);
  assign entry_written = fill_ptr != alloc_ptr && pilot_write_entry == fill_ptr[ENTRY_W-1:0] &&
    pilot_write_group == fill_group;
  assign avail_filled = offer_ptr != fill_ptr && avail.entry == offer_ptr[ENTRY_W-1:0];

  // ---------------------------------------------------------------------------
  // Watched symbol
  // ---------------------------------------------------------------------------
  // One admitted symbol at a time is followed to its avail. The proof picks
  // it freely, so the check holds for every symbol.
  sym_desc_t               in_desc;
  logic      [  EXP_W-1:0] in_exponent;
  logic                    watching;
  logic      [ENTRY_W-1:0] watch_entry;
  sym_desc_t               watch_desc;
  logic      [  EXP_W-1:0] watch_exponent;
  logic                    watch_offer;

  always_ff @(posedge clk) begin
    if (fft_valid) begin
      in_desc     <= fft_beat.desc;
      in_exponent <= fft_beat.exponent;
    end
  end

  assign watch_offer = watching && avail_take && avail.entry == watch_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (admit && !watching && watch_pick) begin
      watching <= 1'b1;
    end else if (watch_offer) begin
      watching <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (admit && !watching && watch_pick) begin
      watch_entry    <= alloc_ptr[ENTRY_W-1:0];
      watch_desc     <= in_desc;
      watch_exponent <= in_exponent;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifdef FORMAL
  p_slot_free : assert property (@(posedge clk) !(rst_n && admit && admit_held));
  p_slot_next : assert property (@(posedge clk) !rst_n || admit_slot == next_slot);
  p_slot_count : assert property (@(posedge clk) !rst_n || slots_used == held);
  p_slot_complete : assert property (@(posedge clk)
    !(rst_n && admit && written + beats_t'(store_write_valid) != beats_t'(BEATS)));
  p_slot_write : assert property (@(posedge clk) !(rst_n && store_write_valid && !write_owned));
  p_slot_read : assert property (@(posedge clk) !(rst_n && store_read_valid && !read_owned));
  p_slot_pass : assert property (@(posedge clk) !rst_n || slot_index == pass_slot);
  p_slot_traj : assert property (@(posedge clk)
    !(rst_n && traj_take && !(passing < held && (pass_slot != newest || newest_full))));
  p_slot_release : assert property (@(posedge clk)
    !(rst_n && slot_release && !(passing != '0 && release_slot == oldest)));
  p_entry_free : assert property (@(posedge clk)
    !(rst_n && admit && allocated >= ring_t'(PILOT_SYMBOLS)));
  p_entry_order : assert property (@(posedge clk) !rst_n || entry_order);
  p_entry_write : assert property (@(posedge clk) !(rst_n && pilot_write_valid && !entry_written));
  p_avail_filled : assert property (@(posedge clk) !(rst_n && avail_valid && !avail_filled));
  p_avail_desc : assert property (@(posedge clk)
    !(rst_n && watch_offer && !(avail.desc == watch_desc && avail.exponent == watch_exponent)));
`else
  p_slot_free : assert property (@(posedge clk) disable iff (!rst_n)
    admit |-> !admit_held);
  p_slot_next : assert property (@(posedge clk) disable iff (!rst_n)
    admit_slot == next_slot);
  p_slot_count : assert property (@(posedge clk) disable iff (!rst_n)
    slots_used == held);
  p_slot_complete : assert property (@(posedge clk) disable iff (!rst_n)
    admit |-> written + beats_t'(store_write_valid) == beats_t'(BEATS));
  p_slot_write : assert property (@(posedge clk) disable iff (!rst_n)
    store_write_valid |-> write_owned);
  p_slot_read : assert property (@(posedge clk) disable iff (!rst_n)
    store_read_valid |-> read_owned);
  p_slot_pass : assert property (@(posedge clk) disable iff (!rst_n)
    slot_index == pass_slot);
  p_slot_traj : assert property (@(posedge clk) disable iff (!rst_n)
    traj_take |-> passing < held && (pass_slot != newest || newest_full));
  p_slot_release : assert property (@(posedge clk) disable iff (!rst_n)
    slot_release |-> passing != '0 && release_slot == oldest);
  p_entry_free : assert property (@(posedge clk) disable iff (!rst_n)
    admit |-> allocated < ring_t'(PILOT_SYMBOLS));
  p_entry_order : assert property (@(posedge clk) disable iff (!rst_n)
    entry_order);
  p_entry_write : assert property (@(posedge clk) disable iff (!rst_n)
    pilot_write_valid |-> entry_written);
  p_avail_filled : assert property (@(posedge clk) disable iff (!rst_n)
    avail_valid |-> avail_filled);
  p_avail_desc : assert property (@(posedge clk) disable iff (!rst_n)
    watch_offer |-> avail.desc == watch_desc && avail.exponent == watch_exponent);
`endif
  // verilog_format: on

endmodule
