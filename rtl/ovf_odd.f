-f rtl/ovf_core.f
rtl/ovf_top.sv
rtl/builds/ovf_build_odd.sv
