rtl/nnq_pkg.sv
rtl/carrier/nnq_carrier_delay.sv
rtl/carrier/nnq_cordic_atan.sv
rtl/carrier/nnq_sincos_rom.sv
rtl/carrier/nnq_rotator.sv
rtl/carrier/nnq_freq_est_pol.sv
rtl/carrier/nnq_freq_est_fine.sv
rtl/carrier/nnq_freq_est.sv
rtl/carrier/nnq_nco.sv
rtl/carrier/nnq_phase_vv.sv
rtl/carrier/nnq_bps_cost.sv
rtl/carrier/nnq_bps_refine.sv
rtl/carrier/nnq_bps_search.sv
rtl/carrier/nnq_phase_bps.sv
rtl/carrier/nnq_unwrap.sv
rtl/carrier/nnq_carrier.sv
dv/unit/carrier/nnq_carrier_tb.sv
