// Macro shapes of the platform and the tile choice for the RAM wrappers
package ut_ram_tile_pkg;

  parameter int unsigned NUM_SP = 15;
  parameter int unsigned NUM_RF = 3;

  // Single-port macros: depth, width
  parameter int unsigned SP_DEPTH[NUM_SP] = '{
      2048,
      256,
      256,
      256,
      256,
      256,
      128,
      64,
      64,
      64,
      64,
      64,
      64,
      32,
      512
  };
  parameter int unsigned SP_WIDTH[NUM_SP] = '{
      39,
      256,
      128,
      64,
      34,
      32,
      64,
      256,
      28,
      25,
      22,
      21,
      20,
      46,
      8
  };

  // Register-file macros, one read and one write port
  parameter int unsigned RF_DEPTH[NUM_RF] = '{128, 64, 32};
  parameter int unsigned RF_WIDTH[NUM_RF] = '{64, 64, 46};

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned macro_depth(bit regfile, int unsigned index);
    return regfile ? RF_DEPTH[index] : SP_DEPTH[index];
  endfunction

  function automatic int unsigned macro_width(bit regfile, int unsigned index);
    return regfile ? RF_WIDTH[index] : SP_WIDTH[index];
  endfunction

  // Smallest total macro area that covers DEPTH x WIDTH
  function automatic int unsigned pick(bit regfile, int unsigned depth, int unsigned width);
    int unsigned best = 0;
    longint unsigned best_bits = '1;
    for (int unsigned i = 0; i < (regfile ? NUM_RF : NUM_SP); i++) begin
      longint unsigned bits = longint'(ceil_div(
          depth, macro_depth(regfile, i)
      )) * ceil_div(
          width, macro_width(regfile, i)
      ) * macro_depth(
          regfile, i
      ) * macro_width(
          regfile, i
      );
      if (bits < best_bits) begin
        best_bits = bits;
        best = i;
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
