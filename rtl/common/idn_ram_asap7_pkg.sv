// idn_ram_asap7_pkg: the ASAP7 platform SRAM macros that the RAM wrappers may tile, with
// their sizes and areas (from the platform's liberty files, in square micrometres), and
// the elaboration-time choice of the macro that covers an array at the least area.
// Used only by idn_ram_1p_asap7 and idn_ram_2p_asap7. No logic lives here.
package idn_ram_asap7_pkg;

  // Single-port macros (fakeram7_*, fakeram_*): clk, ce_in, we_in, addr_in, wd_in, rd_out.
  typedef enum int unsigned {
    SP_FAKERAM7_2048X39 = 0,
    SP_FAKERAM7_256X256 = 1,
    SP_FAKERAM7_64X256  = 2,
    SP_FAKERAM7_256X32  = 3,
    SP_FAKERAM7_128X64  = 4,
    SP_FAKERAM_256X128  = 5,
    SP_FAKERAM_256X64   = 6,
    SP_FAKERAM_512X8    = 7
  } sp_macro_e;

  localparam int unsigned NUM_SP_MACROS = 8;

  // One-read one-write macros (fakeregfile_*): rclk, ren_in, raddr_in, rdata_out, wclk,
  // wen_in, waddr_in, wdata_in, wmask_in.
  typedef enum int unsigned {
    RF_FAKEREGFILE_32X46  = 0,
    RF_FAKEREGFILE_64X64  = 1,
    RF_FAKEREGFILE_128X64 = 2
  } rf_macro_e;

  localparam int unsigned NUM_RF_MACROS = 3;

  // Area charged per macro on top of its own for the placement halo and the read mux.
  localparam int unsigned TILE_OVERHEAD = 50;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_info_t;

  function automatic macro_info_t sp_info(input int unsigned macro);
    case (macro)
      SP_FAKERAM7_2048X39: return '{depth: 2048, width: 39, area: 3354};
      SP_FAKERAM7_256X256: return '{depth: 256, width: 256, area: 2752};
      SP_FAKERAM7_64X256:  return '{depth: 64, width: 256, area: 1518};
      SP_FAKERAM7_256X32:  return '{depth: 256, width: 32, area: 344};
      SP_FAKERAM7_128X64:  return '{depth: 128, width: 64, area: 344};
      SP_FAKERAM_256X128:  return '{depth: 256, width: 128, area: 1376};
      SP_FAKERAM_256X64:   return '{depth: 256, width: 64, area: 688};
      default:             return '{depth: 512, width: 8, area: 172};
    endcase
  endfunction

  function automatic macro_info_t rf_info(input int unsigned macro);
    case (macro)
      RF_FAKEREGFILE_32X46: return '{depth: 32, width: 46, area: 83};
      RF_FAKEREGFILE_64X64: return '{depth: 64, width: 64, area: 230};
      default:              return '{depth: 128, width: 64, area: 276};
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned tile_cost(input macro_info_t info, input int unsigned depth,
                                            input int unsigned width);
    return ceil_div(depth, info.depth) * ceil_div(width, info.width) * (info.area + TILE_OVERHEAD);
  endfunction

  // Macro of the least total area for a depth x width array; ties go to the lower index.
  function automatic int unsigned best_sp_macro(input int unsigned depth, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best      = 0;
    best_cost = tile_cost(sp_info(0), depth, width);
    for (int unsigned m = 1; m < NUM_SP_MACROS; m++) begin
      cost = tile_cost(sp_info(m), depth, width);
      if (cost < best_cost) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_rf_macro(input int unsigned depth, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best      = 0;
    best_cost = tile_cost(rf_info(0), depth, width);
    for (int unsigned m = 1; m < NUM_RF_MACROS; m++) begin
      cost = tile_cost(rf_info(m), depth, width);
      if (cost < best_cost) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
