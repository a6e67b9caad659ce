// Lookup table entry and hash
package ut_lookup_pkg;
  import ut_pkg::*;
  import ut_lookup_hash_pkg::*;

  parameter int unsigned WAY_DEPTH = 1 << HASH_BITS;
  parameter int unsigned MAX_PATH = 16;
  parameter int unsigned PATH_W = $clog2(MAX_PATH);
  parameter int unsigned STASH_W = $clog2(STASH_ENTRIES);

  typedef logic [HASH_BITS-1:0] way_index_t;

  typedef struct packed {
    logic valid;
    inst_id_t key;
    slot_t slot;
  } lk_entry_t;

  parameter int unsigned ENTRY_W = $bits(lk_entry_t);

  // Index bit j is the parity of the key under row j of the way's matrix
  function automatic way_index_t lookup_hash(input bit way, input inst_id_t key);
    way_index_t index;
    for (int unsigned j = 0; j < HASH_BITS; j++) begin
      index[j] = ^(key & HASH_MATRIX[way][j]);
    end
    return index;
  endfunction

endpackage
