rtl/lookup/ut_lookup_hash_pkg.sv
rtl/lookup/ut_lookup_pkg.sv
rtl/lookup/ut_lookup_engine.sv
rtl/lookup/ut_inst_lookup.sv
