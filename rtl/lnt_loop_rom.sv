// Microcode of one loop update. Each step is dst = x + shift(a * b) + round;
// the sequencer stalls a step whose multiplier operand is still in flight, and
// skips a step whose condition is false.
module lnt_loop_rom
  import lnt_loop_pkg::*;
(
    input  logic [UPC_W-1:0] upc,
    output uop_t             uop
);

  always_comb begin
    uop = UOP_NOP;
    case (upc)
      // v_w = round(v)
      6'd0: begin
        uop.x_en = 1'b1;
        uop.x_reg = R_V;
        uop.b_sel = B_ZERO;
        uop.round = ROUND_HALF;
        uop.result = RESULT_WORD;
        uop.dst = R_VW;
      end

      // ehat = e_p + (v_w - F_k) 20000 N_k + (v_w - F_k1) 40000 N_k1
      6'd1: begin
        uop.a_sel = A_E_PLL;
        uop.a_signed = 1'b1;
        uop.b_sel = B_ONE;
        uop.dst = R_EHAT;
      end
      6'd2: begin
        uop.a_sel = A_F_K;
        uop.b_sel = B_SPAN_K;
        uop.x_en  = 1'b1;
        uop.x_reg = R_EHAT;
        uop.dst   = R_EHAT;
      end
      6'd3: begin
        uop.a_sel = A_F_K1;
        uop.b_sel = B_SPAN_K1;
        uop.x_en  = 1'b1;
        uop.x_reg = R_EHAT;
        uop.dst   = R_EHAT;
      end

      // Frequency and error terms
      6'd4: begin
        uop.a_sel = A_E_FLL;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_FLL_K2;
        uop.shift = SHIFT_COEF;
        uop.dst = R_SUM3;
      end
      6'd5: begin
        uop.a_sel = A_E_FLL;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_FLL_K1;
        uop.shift = SHIFT_COEF;
        uop.dst = R_SUM2;
      end
      6'd6: begin
        uop.a_sel = A_DLL;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_DLL_K2;
        uop.shift = SHIFT_COEF;
        uop.dst = R_DLL2;
      end
      6'd7: begin
        uop.a_sel = A_E_SC;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_SC_K2;
        uop.shift = SHIFT_COEF;
        uop.dst = R_SC2;
      end

      6'd8: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_VW;
        uop.b_sel = B_SPAN;
        uop.x_en  = 1'b1;
        uop.x_reg = R_EHAT;
        uop.dst   = R_EHAT;
      end

      // v + a
      6'd9: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_A;
        uop.b_sel = B_ONE;
        uop.x_en  = 1'b1;
        uop.x_reg = R_V;
        uop.dst   = R_V;
      end
      6'd10: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_A;
        uop.b_sel = B_ONE;
        uop.shift = SHIFT_WORD;
        uop.x_en  = 1'b1;
        uop.x_reg = R_V;
        uop.dst   = R_V;
      end

      // Pull-in sum, kept as sum(D) << (32 - G)
      6'd11: begin
        uop.cond = COND_PULLIN_SUM;
        uop.a_sel = A_DLL;
        uop.a_signed = 1'b1;
        uop.b_sel = B_ONE;
        uop.shift = SHIFT_PULLIN;
        uop.x_en = 1'b1;
        uop.x_reg = R_PS;
        uop.dst = R_PS;
      end

      // u = u + N C(DLL_K2, D)
      6'd12: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_DLL2;
        uop.b_sel = B_N;
        uop.x_en  = 1'b1;
        uop.x_reg = R_U;
        uop.dst   = R_U;
      end
      6'd13: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_DLL2;
        uop.b_sel = B_N;
        uop.shift = SHIFT_WORD;
        uop.x_en  = 1'b1;
        uop.x_reg = R_U;
        uop.dst   = R_U;
      end

      // z = z + N C(SC_K2, e_s)
      6'd14: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_SC2;
        uop.b_sel = B_N;
        uop.x_en  = 1'b1;
        uop.x_reg = R_Z;
        uop.dst   = R_Z;
      end
      6'd15: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_SC2;
        uop.b_sel = B_N;
        uop.shift = SHIFT_WORD;
        uop.x_en  = 1'b1;
        uop.x_reg = R_Z;
        uop.dst   = R_Z;
      end

      // PLL terms on ehat
      6'd16: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_EHAT;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_PLL_K3;
        uop.shift = SHIFT_COEF;
        uop.x_en = 1'b1;
        uop.x_reg = R_SUM3;
        uop.dst = R_SUM3;
      end
      6'd17: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_EHAT;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_PLL_K2;
        uop.shift = SHIFT_COEF;
        uop.x_en = 1'b1;
        uop.x_reg = R_SUM2;
        uop.dst = R_SUM2;
      end

      // F_TICK + dll
      6'd18: begin
        uop.a_sel = A_DLL;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_DLL_K1;
        uop.shift = SHIFT_COEF;
        uop.x_en = 1'b1;
        uop.x_reg = R_U;
        uop.round = ROUND_HALF;
        uop.result = RESULT_WORD;
        uop.dst = R_DLL;
      end
      6'd19: begin
        uop.a_sel = A_F_TICK;
        uop.b_sel = B_ONE;
        uop.shift = SHIFT_WORD;
        uop.x_en = 1'b1;
        uop.x_reg = R_DLL;
        uop.result = RESULT_WORD;
        uop.dst = R_DLL;
      end

      // sc
      6'd20: begin
        uop.a_sel = A_E_SC;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_SC_K1;
        uop.shift = SHIFT_COEF;
        uop.x_en = 1'b1;
        uop.x_reg = R_Z;
        uop.round = ROUND_HALF;
        uop.result = RESULT_WORD;
        uop.dst = R_SC;
      end

      // Pull-in delta = (Davg Gc) >>> 14
      6'd21: begin
        uop.cond = COND_PULLIN_LAST;
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_PS;
        uop.a_signed = 1'b1;
        uop.b_sel = B_GC;
        uop.shift = SHIFT_DELTA;
        uop.dst = R_DELTA;
      end

      // a = a + N^2 (C(PLL_K3, ehat) + C(FLL_K2, e_f))
      6'd22: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_SUM3;
        uop.b_sel = B_N2;
        uop.x_en  = 1'b1;
        uop.x_reg = R_A;
        uop.dst   = R_A;
      end
      6'd23: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_SUM3;
        uop.b_sel = B_N2;
        uop.shift = SHIFT_WORD;
        uop.x_en  = 1'b1;
        uop.x_reg = R_A;
        uop.dst   = R_A;
      end

      // v = v + a (new) + N (C(PLL_K2, ehat) + C(FLL_K1, e_f))
      6'd24: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_SUM3;
        uop.b_sel = B_N2;
        uop.x_en  = 1'b1;
        uop.x_reg = R_V;
        uop.dst   = R_V;
      end
      6'd25: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_SUM3;
        uop.b_sel = B_N2;
        uop.shift = SHIFT_WORD;
        uop.x_en  = 1'b1;
        uop.x_reg = R_V;
        uop.dst   = R_V;
      end
      6'd26: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_SUM2;
        uop.b_sel = B_N;
        uop.x_en  = 1'b1;
        uop.x_reg = R_V;
        uop.dst   = R_V;
      end
      6'd27: begin
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_SUM2;
        uop.b_sel = B_N;
        uop.shift = SHIFT_WORD;
        uop.x_en  = 1'b1;
        uop.x_reg = R_V;
        uop.dst   = R_V;
      end

      // Controlled carrier word
      6'd28: begin
        uop.a_sel = A_REG_LO;
        uop.a_reg = R_EHAT;
        uop.a_signed = 1'b1;
        uop.b_sel = B_COEF;
        uop.coef = COEF_PLL_K1;
        uop.shift = SHIFT_COEF;
        uop.x_en = 1'b1;
        uop.x_reg = R_V;
        uop.round = ROUND_HALF;
        uop.result = RESULT_WORD;
        uop.dst = R_WORD;
      end

      // W_C - F_SC + sc, modes 2 and 5
      6'd29: begin
        uop.cond = COND_B1I_DERIVED;
        uop.a_sel = A_F_SC;
        uop.b_sel = B_MINUS_ONE;
        uop.shift = SHIFT_WORD;
        uop.x_en = 1'b1;
        uop.x_reg = R_WORD;
        uop.result = RESULT_WORD;
        uop.dst = R_B1I;
      end
      6'd30: begin
        uop.cond = COND_B1I_DERIVED;
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_SC;
        uop.b_sel = B_ONE;
        uop.shift = SHIFT_WORD;
        uop.x_en = 1'b1;
        uop.x_reg = R_B1I;
        uop.result = RESULT_WORD;
        uop.dst = R_B1I;
      end

      // Mode 1 keeps W_I + F_SC here, the argument of q763
      6'd31: begin
        uop.cond = COND_B1I_CARRIER;
        uop.a_sel = A_F_SC;
        uop.b_sel = B_ONE;
        uop.shift = SHIFT_WORD;
        uop.x_en = 1'b1;
        uop.x_reg = R_WORD;
        uop.result = RESULT_WORD;
        uop.dst = R_B1I;
      end

      // Code word, modes 2 to 5
      6'd32: begin
        uop.cond = COND_B1C_CARRIER;
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_WORD;
        uop.a_signed = 1'b1;
        uop.b_sel = B_Q770;
        uop.x_en = 1'b1;
        uop.x_reg = R_DLL;
        uop.round = ROUND_HALF;
        uop.result = RESULT_WORD;
        uop.dst = R_CODE;
      end

      // Subtracting q110 rounds -W q110 with 2^31 - 1, which equals -round(W q110)
      6'd33: begin
        uop.cond = COND_B1I_DERIVED;
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_WORD;
        uop.a_signed = 1'b1;
        uop.b_sel = B_Q110_NEG;
        uop.x_en = 1'b1;
        uop.x_reg = R_B1I;
        uop.round = ROUND_HALF_DOWN;
        uop.result = RESULT_WORD;
        uop.dst = R_B1I;
      end

      // Code word, mode 1
      6'd34: begin
        uop.cond = COND_B1I_CARRIER;
        uop.a_sel = A_REG_HI;
        uop.a_reg = R_B1I;
        uop.a_signed = 1'b1;
        uop.b_sel = B_Q763;
        uop.x_en = 1'b1;
        uop.x_reg = R_DLL;
        uop.round = ROUND_HALF;
        uop.result = RESULT_WORD;
        uop.dst = R_CODE;
        uop.last = 1'b1;
      end

      // Outside the program, v = v + 0
      default: begin
        uop.x_en = 1'b1;
        uop.last = 1'b1;
      end
    endcase
  end

endmodule
