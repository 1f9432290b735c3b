-f rtl/ovf_core.f
rtl/ovf_top.sv
