// =============================================================================
// ks_ram_1p_macro.sv
// One one-port SRAM macro of a given kind
// =============================================================================
module ks_ram_1p_macro
  import ks_ram_pkg::*;
#(
  parameter int KIND   = 0,
  parameter int ADDR_W = $clog2(depth_1p(KIND)),
  parameter int DATA_W = width_1p(KIND)
) (
  input  logic              clk,
  input  logic              men,
  input  logic              wen,
  input  logic              ren,
  input  logic [ADDR_W-1:0] addr,
  input  logic [DATA_W-1:0] din,
  output logic [DATA_W-1:0] dout
);

  // Bit masks are all ones and the BIST port is parked
  generate
    case (KIND)
      0: begin : g_kind_0
        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      1: begin : g_kind_1
        RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      2: begin : g_kind_2
        RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      3: begin : g_kind_3
        RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      4: begin : g_kind_4
        RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      5: begin : g_kind_5
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      6: begin : g_kind_6
        RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      7: begin : g_kind_7
        RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      8: begin : g_kind_8
        RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      9: begin : g_kind_9
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      10: begin : g_kind_10
        RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      11: begin : g_kind_11
        RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      12: begin : g_kind_12
        RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      13: begin : g_kind_13
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      14: begin : g_kind_14
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      15: begin : g_kind_15
        RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      16: begin : g_kind_16
        RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ('1),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
        );
      end
      17: begin : g_kind_17
        RM_IHPSG13_1P_8192x32_c4 u_macro (
          .A_CLK (clk),
          .A_MEN (men),
          .A_WEN (wen),
          .A_REN (ren),
          .A_ADDR(addr),
          .A_DIN (din),
          .A_DLY (1'b1),
          .A_DOUT(dout)
        );
      end
      default:
      begin : g_kind_unknown
        $error("ks_ram_1p_macro: no one-port macro of kind %0d", KIND);
      end
    endcase
  endgenerate

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  if (ADDR_W != $clog2(depth_1p(KIND)) || DATA_W != width_1p(KIND)) begin : g_shape_check
    $error("ks_ram_1p_macro: ports do not match macro kind %0d", KIND);
  end

  a_controls_known : assert property (@(posedge clk) !$isunknown(men));
  // verilog_format: on

endmodule
