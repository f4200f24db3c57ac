// elb_tb_dfi_mon: decodes the DDR4 commands on the DFI command interface (per phase, per rank
// with CS_n low: ACT_n, RAS_n/CAS_n/WE_n, A10; a REF with CKE falling is a self-refresh entry)
// and tracks the open/idle state of every bank, for the DFI covergroups of elb_cov_dfi (command
// against bank state, state transitions, consecutive command pairs, pairs per rank and bank
// group, back-to-back command pairs per rank), and reports every REF to the race coverage.
module elb_tb_dfi_mon #(
    parameter int unsigned NPH = 4,
    parameter int unsigned NR  = 2,
    parameter int unsigned BGW = 2,
    parameter int unsigned BAW = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NPH-1:0][   17:0] dfi_address,
    input logic [NPH-1:0][BAW-1:0] dfi_bank,
    input logic [NPH-1:0][BGW-1:0] dfi_bg,
    input logic [NPH-1:0]          dfi_act_n,
    input logic [NPH-1:0]          dfi_ras_n,
    input logic [NPH-1:0]          dfi_cas_n,
    input logic [NPH-1:0]          dfi_we_n,
    input logic [NPH-1:0][ NR-1:0] dfi_cs_n,
    input logic [NPH-1:0][ NR-1:0] dfi_cke
);
  import elb_dv_pkg::*;

  localparam int unsigned NBANK = NR * (1 << BGW) * (1 << BAW);

  bit open[NBANK];
  int unsigned prev_cmd;
  int unsigned prev_rank;
  int unsigned prev_bg;
  int unsigned prev_ba;
  bit have_prev;
  int unsigned n_cmd;
  int unsigned prev_rbg[NR][1<<BGW];  // previous bank command per rank and bank group, 0: none
  int unsigned prev_rk[NR];  // previous command of the rank for cg_pair_rank, 0: none
  bit cke_q[NR];  // CKE of the rank in the phase before

  // DDR4 command truth table (ACT_n low: ACT; else RAS_n, CAS_n, WE_n), elb_pkg::elb_cmd_e codes.
  function automatic int unsigned decode(bit act_n, bit ras_n, bit cas_n, bit we_n, bit a10);
    if (!act_n) return 1;
    case ({
      ras_n, cas_n, we_n
    })
      3'b000:  return 9;  // MRS
      3'b001:  return 8;  // REF
      3'b010:  return a10 ? 3 : 2;  // PREA / PRE
      3'b100:  return a10 ? 7 : 6;  // WRA / WR
      3'b101:  return a10 ? 5 : 4;  // RDA / RD
      3'b110:  return a10 ? 10 : 11;  // ZQCL / ZQCS
      default: return 0;  // NOP or reserved
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (open[i]) open[i] = 0;
      foreach (prev_rbg[i, j]) prev_rbg[i][j] = 0;
      foreach (prev_rk[i]) prev_rk[i] = 0;
      foreach (cke_q[i]) cke_q[i] = 0;
      have_prev = 0;
    end else begin
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        for (int unsigned r = 0; r < NR; r++) begin
          int unsigned c, b, bg, ba;
          bit cke_was;
          cke_was  = cke_q[r];
          cke_q[r] = dfi_cke[ph][r];
          if (dfi_cs_n[ph][r]) continue;
          c = decode(dfi_act_n[ph], dfi_ras_n[ph], dfi_cas_n[ph], dfi_we_n[ph],
                     dfi_address[ph][10]);
          if (c == 8 && cke_was && !dfi_cke[ph][r]) c = 12;  // SRE
          if (c == 0) continue;
          bg = int'(dfi_bg[ph]);
          ba = int'(dfi_bank[ph]);
          b  = (r * (1 << BGW) + bg) * (1 << BAW) + ba;
          n_cmd++;
          if (c == 8 && g_env_cov_race != null) g_env_cov_race.ref_cmd(r);
          if (g_env_cov_dfi != null) begin
            // Back-to-back pairs per rank; ZQCL (init only) and SRE end a sequence.
            if (c inside {[1 : 9], 11}) begin
              if (prev_rk[r] != 0) g_env_cov_dfi.sample_pair_rank(prev_rk[r], c);
              prev_rk[r] = c;
            end else begin
              prev_rk[r] = 0;
            end
            g_env_cov_dfi.sample_cmd(c, open[b]);
            if (have_prev && c inside {1, 2, 4, 5, 6, 7}) begin
              int unsigned rel;
              if (r != prev_rank) rel = 3;
              else if (bg != prev_bg) rel = 2;
              else if (ba != prev_ba) rel = 1;
              else rel = 0;
              g_env_cov_dfi.sample_pair(prev_cmd, c, rel);
            end
            if (c inside {1, 2, 4, 5, 6, 7}) begin
              if (prev_rbg[r][bg] != 0) g_env_cov_dfi.sample_pair_rbg(prev_rbg[r][bg], c, r, bg);
              prev_rbg[r][bg] = c;
            end
            // Transitions: bank commands on their bank, PREA, REF and MRS on every bank of the
            // rank (the DDR4 rules allow REF and MRS only with all banks idle).
            if (c inside {3, 8, 9}) begin
              for (int unsigned k = 0; k < NBANK / NR; k++) begin
                g_env_cov_dfi.sample_trans(c, open[r*(NBANK/NR)+k]);
              end
            end else if (c inside {1, 2, 4, 5, 6, 7}) begin
              g_env_cov_dfi.sample_trans(c, open[b]);
            end
          end
          case (c)
            1: open[b] = 1;
            2, 5, 7: open[b] = 0;
            3: for (int unsigned k = 0; k < NBANK / NR; k++) open[r*(NBANK/NR)+k] = 0;
            default: ;
          endcase
          if (c inside {1, 2, 4, 5, 6, 7}) begin
            have_prev = 1;
            prev_cmd  = c;
            prev_rank = r;
            prev_bg   = bg;
            prev_ba   = ba;
          end
        end
      end
    end
  end

endmodule : elb_tb_dfi_mon
