// Macro shapes of the platform and the tile choice for the RAM wrappers
package ut_ram_tile_pkg;

  parameter int unsigned NUM_SP = 15;
  parameter int unsigned NUM_RF = 3;

  // Single-port macros: words, bits, and the outline of their LEF in nm
  parameter int unsigned SP_DEPTH[NUM_SP] = '{
      2048,  // fakeram7_2048x39
      256,  // fakeram7_256x256
      256,  // fakeram_256x128
      256,  // fakeram_256x64
      256,  // fakeram7_256x34
      256,  // fakeram7_256x32
      128,  // fakeram7_128x64
      64,  // fakeram7_64x256
      64,  // fakeram7_64x28
      64,  // fakeram7_64x25
      64,  // fakeram_64x22
      64,  // fakeram7_64x21
      64,  // fakeram_64x20
      32,  // fakeram_32x46
      512  // fakeram_512x8
  };
  parameter int unsigned SP_WIDTH[NUM_SP] = '{
      39,  // fakeram7_2048x39
      256,  // fakeram7_256x256
      128,  // fakeram_256x128
      64,  // fakeram_256x64
      34,  // fakeram7_256x34
      32,  // fakeram7_256x32
      64,  // fakeram7_128x64
      256,  // fakeram7_64x256
      28,  // fakeram7_64x28
      25,  // fakeram7_64x25
      22,  // fakeram_64x22
      21,  // fakeram7_64x21
      20,  // fakeram_64x20
      46,  // fakeram_32x46
      8  // fakeram_512x8
  };
  parameter int unsigned SP_X_NM[NUM_SP] = '{
      20330,  // fakeram7_2048x39
      33250,  // fakeram7_256x256
      16720,  // fakeram_256x128
      16720,  // fakeram_256x64
      8930,  // fakeram7_256x34
      8360,  // fakeram7_256x32
      16720,  // fakeram7_128x64
      33250,  // fakeram7_64x256
      14630,  // fakeram7_64x28
      13110,  // fakeram7_64x25
      5890,  // fakeram_64x22
      5510,  // fakeram7_64x21
      5320,  // fakeram_64x20
      6080,  // fakeram_32x46
      4180  // fakeram_512x8
  };
  parameter int unsigned SP_Y_NM[NUM_SP] = '{
      166600,  // fakeram7_2048x39
      84000,  // fakeram7_256x256
      84000,  // fakeram_256x128
      42000,  // fakeram_256x64
      42000,  // fakeram7_256x34
      42000,  // fakeram7_256x32
      21600,  // fakeram7_128x64
      46800,  // fakeram7_64x256
      6000,  // fakeram7_64x28
      6000,  // fakeram7_64x25
      11200,  // fakeram_64x22
      11200,  // fakeram7_64x21
      11200,  // fakeram_64x20
      11200,  // fakeram_32x46
      42000  // fakeram_512x8
  };

  // Register-file macros, one read and one write port
  parameter int unsigned RF_DEPTH[NUM_RF] = '{
      128,  // fakeregfile_128x64
      64,  // fakeregfile_64x64
      32  // fakeregfile_32x46
  };
  parameter int unsigned RF_WIDTH[NUM_RF] = '{
      64,  // fakeregfile_128x64
      64,  // fakeregfile_64x64
      46  // fakeregfile_32x46
  };
  parameter int unsigned RF_X_NM[NUM_RF] = '{
      8360,  // fakeregfile_128x64
      8360,  // fakeregfile_64x64
      6080  // fakeregfile_32x46
  };
  parameter int unsigned RF_Y_NM[NUM_RF] = '{
      33600,  // fakeregfile_128x64
      28000,  // fakeregfile_64x64
      16800  // fakeregfile_32x46
  };

  // Free room the layout keeps on each side of every macro, in nm. These are
  // the rows' halo of the layout config (MACRO_ROWS_HALO_X, MACRO_ROWS_HALO_Y)
  // and must follow it: no cell is placed that close to a macro, so the
  // strip costs a macro as much as its outline does.
  parameter int unsigned HALO_X_NM = 4000;
  parameter int unsigned HALO_Y_NM = 2000;

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned macro_depth(bit regfile, int unsigned index);
    return regfile ? RF_DEPTH[index] : SP_DEPTH[index];
  endfunction

  function automatic int unsigned macro_width(bit regfile, int unsigned index);
    return regfile ? RF_WIDTH[index] : SP_WIDTH[index];
  endfunction

  // Outline with the halo on every side
  function automatic longint unsigned macro_area(bit regfile, int unsigned index);
    longint unsigned x_nm = regfile ? RF_X_NM[index] : SP_X_NM[index];
    longint unsigned y_nm = regfile ? RF_Y_NM[index] : SP_Y_NM[index];
    return (x_nm + 2 * HALO_X_NM) * (y_nm + 2 * HALO_Y_NM);
  endfunction

  function automatic int unsigned tile_count(bit regfile, int unsigned index, int unsigned depth,
                                             int unsigned width);
    return ceil_div(depth, macro_depth(regfile, index)) *
        ceil_div(width, macro_width(regfile, index));
  endfunction

  // Macro that covers DEPTH x WIDTH in the least area with halo, then in the
  // fewest macros. Unused words and bits cost their share of it.
  function automatic int unsigned pick(bit regfile, int unsigned depth, int unsigned width);
    int unsigned best = 0;
    int unsigned best_count = '1;
    longint unsigned best_area = '1;
    for (int unsigned i = 0; i < (regfile ? NUM_RF : NUM_SP); i++) begin
      int unsigned count = tile_count(regfile, i, depth, width);
      longint unsigned area = longint'(count) * macro_area(regfile, i);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best = i;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_sp(int unsigned depth, int unsigned width);
    return pick(1'b0, depth, width);
  endfunction

  function automatic int unsigned pick_rf(int unsigned depth, int unsigned width);
    return pick(1'b1, depth, width);
  endfunction

endpackage
