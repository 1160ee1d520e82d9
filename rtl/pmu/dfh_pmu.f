rtl/common/dfh_clk_gate.sv
rtl/pmu/dfh_pmu_pkg.sv
rtl/pmu/dfh_pmu_idle.sv
rtl/pmu/dfh_pmu.sv
