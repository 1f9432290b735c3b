-f rtl/ovf_common.f
-f rtl/rdp/ovf_rdp_core.f
rtl/rdp/ovf_rdp_top.sv
