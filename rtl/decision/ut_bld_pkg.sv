// Decision as the order builder's queue keeps it
package ut_bld_pkg;
  import ut_pkg::*;

  // A leg without its mid, which no record carries
  typedef struct packed {
    slot_t slot;
    inst_id_t inst_id;
    side_e side;
    qty_t qty;
    price_t price;
  } bld_leg_t;

  // Risk's values end at risk, so they are left out too
  typedef struct packed {
    dk_kind_e kind;
    order_id_t order_id;
    pair_t pair;
    action_e action;
    logic basket;
    bld_leg_t [NUM_LEGS-1:0] leg;
    epoch_t epoch;
    trace_t trace;
    frame_end_t fend;
  } bld_entry_t;

  parameter int unsigned BLD_ENTRY_W = $bits(bld_entry_t);

  // Flop arrays above this size go behind the RAM wrappers
  parameter int unsigned BLD_FLOP_MEM_BITS = 4096;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bld_entry_t bld_entry(dec_t dec);
    bld_entry_t entry;
    entry.kind = dec.kind;
    entry.order_id = dec.order_id;
    entry.pair = dec.pair;
    entry.action = dec.action;
    entry.basket = dec.basket;
    for (int l = 0; l < NUM_LEGS; l++) begin
      entry.leg[l] = '{
          slot: dec.leg[l].slot,
          inst_id: dec.leg[l].inst_id,
          side: dec.leg[l].side,
          qty: dec.leg[l].qty,
          price: dec.leg[l].price
      };
    end
    entry.epoch = dec.epoch;
    entry.trace = dec.trace;
    entry.fend  = dec.fend;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Leg of a group's last record: b for a pair, c for a basket
  function automatic leg_t last_leg(logic basket);
    return basket ? leg_t'(2) : leg_t'(1);
  endfunction

endpackage
