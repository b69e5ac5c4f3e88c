// ASAP7 memory macros behind the RAM wrappers
//
// An array is tiled with the macro of least placed area, counting a 2 um halo
// on every side. Examples:
//   kap_ram_sp    64 x 512     2 x fakeram7_64x256
//   kap_ram_sp    20,480 x 16  80 x fakeram_512x8
//   kap_ram_sp    5,120 x 64   20 x fakeram_256x64
//   kap_ram_1r1w  64 x 640     10 x fakeregfile_64x64
//   kap_ram_1r1w  128 x 360    6 x fakeregfile_128x64
//   kap_ram_1r1w  2,048 x 32   16 x fakeregfile_128x64
//   kap_ram_1r1w  32 x 192     5 x fakeregfile_32x46

// Arrays up to this size stay in flops
localparam integer KAP_RAM_FLOP_BITS = 4096;

// Halo per side, 0.1 um
localparam integer KAP_RAM_HALO = 20;

// Single-port macros
localparam integer KAP_SP_MACROS = 8;
localparam integer KAP_SP_FAKERAM7_64X256 = 0;
localparam integer KAP_SP_FAKERAM7_128X64 = 1;
localparam integer KAP_SP_FAKERAM7_256X32 = 2;
localparam integer KAP_SP_FAKERAM7_256X256 = 3;
localparam integer KAP_SP_FAKERAM7_2048X39 = 4;
localparam integer KAP_SP_FAKERAM_256X64 = 5;
localparam integer KAP_SP_FAKERAM_256X128 = 6;
localparam integer KAP_SP_FAKERAM_512X8 = 7;

// 1R1W macros
localparam integer KAP_RF_MACROS = 3;
localparam integer KAP_RF_FAKEREGFILE_128X64 = 0;
localparam integer KAP_RF_FAKEREGFILE_64X64 = 1;
localparam integer KAP_RF_FAKEREGFILE_32X46 = 2;

function integer kap_clog2;
  input integer value;
  integer remaining;
  begin
    kap_clog2 = 0;
    remaining = value - 1;
    while (remaining > 0) begin
      kap_clog2 = kap_clog2 + 1;
      remaining = remaining >> 1;
    end
  end
endfunction

// Word width, depth, and outline in 0.1 um
function integer kap_sp_macro_width;
  input integer macro;
  begin
    case (macro)
      KAP_SP_FAKERAM7_64X256:  kap_sp_macro_width = 256;
      KAP_SP_FAKERAM7_128X64:  kap_sp_macro_width = 64;
      KAP_SP_FAKERAM7_256X32:  kap_sp_macro_width = 32;
      KAP_SP_FAKERAM7_256X256: kap_sp_macro_width = 256;
      KAP_SP_FAKERAM7_2048X39: kap_sp_macro_width = 39;
      KAP_SP_FAKERAM_256X64:   kap_sp_macro_width = 64;
      KAP_SP_FAKERAM_256X128:  kap_sp_macro_width = 128;
      default:                 kap_sp_macro_width = 8;
    endcase
  end
endfunction

function integer kap_sp_macro_depth;
  input integer macro;
  begin
    case (macro)
      KAP_SP_FAKERAM7_64X256:  kap_sp_macro_depth = 64;
      KAP_SP_FAKERAM7_128X64:  kap_sp_macro_depth = 128;
      KAP_SP_FAKERAM7_256X32:  kap_sp_macro_depth = 256;
      KAP_SP_FAKERAM7_256X256: kap_sp_macro_depth = 256;
      KAP_SP_FAKERAM7_2048X39: kap_sp_macro_depth = 2048;
      KAP_SP_FAKERAM_256X64:   kap_sp_macro_depth = 256;
      KAP_SP_FAKERAM_256X128:  kap_sp_macro_depth = 256;
      default:                 kap_sp_macro_depth = 512;
    endcase
  end
endfunction

function integer kap_sp_macro_area;
  input integer macro;
  integer size_x;
  integer size_y;
  begin
    case (macro)
      KAP_SP_FAKERAM7_64X256: begin
        size_x = 333;
        size_y = 468;
      end
      KAP_SP_FAKERAM7_128X64: begin
        size_x = 167;
        size_y = 216;
      end
      KAP_SP_FAKERAM7_256X32: begin
        size_x = 84;
        size_y = 420;
      end
      KAP_SP_FAKERAM7_256X256: begin
        size_x = 333;
        size_y = 840;
      end
      KAP_SP_FAKERAM7_2048X39: begin
        size_x = 203;
        size_y = 1666;
      end
      KAP_SP_FAKERAM_256X64: begin
        size_x = 167;
        size_y = 420;
      end
      KAP_SP_FAKERAM_256X128: begin
        size_x = 167;
        size_y = 840;
      end
      default: begin
        size_x = 42;
        size_y = 420;
      end
    endcase
    kap_sp_macro_area = (size_x + 2 * KAP_RAM_HALO) * (size_y + 2 * KAP_RAM_HALO);
  end
endfunction

function integer kap_sp_macro_pick;
  input integer width;
  input integer depth;
  integer macro;
  integer tiles;
  integer cost;
  integer best_cost;
  begin
    kap_sp_macro_pick = 0;
    best_cost = 0;
    for (macro = 0; macro < KAP_SP_MACROS; macro = macro + 1) begin
      tiles = ((width + kap_sp_macro_width(macro) - 1) / kap_sp_macro_width(macro)) *
          ((depth + kap_sp_macro_depth(macro) - 1) / kap_sp_macro_depth(macro));
      cost = tiles * kap_sp_macro_area(macro);
      if (macro == 0 || cost < best_cost) begin
        best_cost = cost;
        kap_sp_macro_pick = macro;
      end
    end
  end
endfunction

function integer kap_rf_macro_width;
  input integer macro;
  begin
    case (macro)
      KAP_RF_FAKEREGFILE_128X64: kap_rf_macro_width = 64;
      KAP_RF_FAKEREGFILE_64X64:  kap_rf_macro_width = 64;
      default:                   kap_rf_macro_width = 46;
    endcase
  end
endfunction

function integer kap_rf_macro_depth;
  input integer macro;
  begin
    case (macro)
      KAP_RF_FAKEREGFILE_128X64: kap_rf_macro_depth = 128;
      KAP_RF_FAKEREGFILE_64X64:  kap_rf_macro_depth = 64;
      default:                   kap_rf_macro_depth = 32;
    endcase
  end
endfunction

function integer kap_rf_macro_area;
  input integer macro;
  integer size_x;
  integer size_y;
  begin
    case (macro)
      KAP_RF_FAKEREGFILE_128X64: begin
        size_x = 84;
        size_y = 336;
      end
      KAP_RF_FAKEREGFILE_64X64: begin
        size_x = 84;
        size_y = 280;
      end
      default: begin
        size_x = 61;
        size_y = 168;
      end
    endcase
    kap_rf_macro_area = (size_x + 2 * KAP_RAM_HALO) * (size_y + 2 * KAP_RAM_HALO);
  end
endfunction

function integer kap_rf_macro_pick;
  input integer width;
  input integer depth;
  integer macro;
  integer tiles;
  integer cost;
  integer best_cost;
  begin
    kap_rf_macro_pick = 0;
    best_cost = 0;
    for (macro = 0; macro < KAP_RF_MACROS; macro = macro + 1) begin
      tiles = ((width + kap_rf_macro_width(macro) - 1) / kap_rf_macro_width(macro)) *
          ((depth + kap_rf_macro_depth(macro) - 1) / kap_rf_macro_depth(macro));
      cost = tiles * kap_rf_macro_area(macro);
      if (macro == 0 || cost < best_cost) begin
        best_cost = cost;
        kap_rf_macro_pick = macro;
      end
    end
  end
endfunction
