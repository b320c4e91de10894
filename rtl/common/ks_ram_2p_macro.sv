// =============================================================================
// ks_ram_2p_macro.sv
// One two-port SRAM macro of a given kind
// =============================================================================
module ks_ram_2p_macro
  import ks_ram_pkg::*;
#(
  parameter int KIND   = 0,
  parameter int ADDR_W = $clog2(depth_2p(KIND)),
  parameter int DATA_W = width_2p(KIND)
) (
  input  logic              clk,
  input  logic              write_en,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [DATA_W-1:0] write_data,
  input  logic              read_en,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [DATA_W-1:0] read_data
);

  // Port A only writes and port B only reads, so the data output of A is left
  // open. Bit masks are all ones on A and the BIST ports are parked.
  // verilator lint_off PINCONNECTEMPTY
  generate
    case (KIND)
      0: begin : g_kind_0
        RM_IHPSG13_2P_64x22_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (write_en),
          .A_WEN (1'b1),
          .A_REN (1'b0),
          .A_ADDR(write_addr),
          .A_DIN (write_data),
          .A_DLY (1'b1),
          .A_DOUT(),
          .B_CLK (clk),
          .B_MEN (read_en),
          .B_WEN (1'b0),
          .B_REN (1'b1),
          .B_ADDR(read_addr),
          .B_DIN ('0),
          .B_DLY (1'b1),
          .B_DOUT(read_data)
        );
      end
      1: begin : g_kind_1
        RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (write_en),
          .A_WEN (1'b1),
          .A_REN (1'b0),
          .A_ADDR(write_addr),
          .A_DIN (write_data),
          .A_DLY (1'b1),
          .A_DOUT(),
          .B_CLK (clk),
          .B_MEN (read_en),
          .B_WEN (1'b0),
          .B_REN (1'b1),
          .B_ADDR(read_addr),
          .B_DIN ('0),
          .B_DLY (1'b1),
          .B_DOUT(read_data)
        );
      end
      2: begin : g_kind_2
        RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      3: begin : g_kind_3
        RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      4: begin : g_kind_4
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      5: begin : g_kind_5
        RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      6: begin : g_kind_6
        RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      7: begin : g_kind_7
        RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      8: begin : g_kind_8
        RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      9: begin : g_kind_9
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_en),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (write_addr),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_en),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
        );
      end
      default:
      begin : g_kind_unknown
        $error("ks_ram_2p_macro: no two-port macro of kind %0d", KIND);
      end
    endcase
  endgenerate
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  if (ADDR_W != $clog2(depth_2p(KIND)) || DATA_W != width_2p(KIND)) begin : g_shape_check
    $error("ks_ram_2p_macro: ports do not match macro kind %0d", KIND);
  end

  a_controls_known : assert property (@(posedge clk) !$isunknown({write_en, read_en}));

  // The macro has no collision logic between its ports
  a_no_collision : assert property (@(posedge clk)
    !(write_en && read_en && write_addr == read_addr));
  // verilog_format: on

endmodule
