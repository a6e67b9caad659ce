+incdir+../../model
../../../rtl/pkg/ut_pkg.sv
../../model/ut_ref_pkg.sv
../../model/tb_refmodel.sv
