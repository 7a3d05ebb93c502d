-f rtl/common.f
+incdir+dv/unit/back
rtl/izs_detrend_chain.v
rtl/izs_detrend_lane.v
rtl/izs_detrend.v
rtl/izs_boxcar_lane.v
rtl/izs_boxcar.v
rtl/izs_cand_lane.v
rtl/izs_cand_out.v
rtl/izs_cand.v
dv/tb/izs_check_pkg.sv
dv/checkers/izs_common_chk.sv
dv/checkers/izs_detrend_chk.sv
dv/checkers/izs_boxcar_chk.sv
dv/checkers/izs_cand_chk.sv
dv/unit/back/tb_back.sv
