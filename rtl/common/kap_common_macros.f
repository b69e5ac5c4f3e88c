+define+KAP_ASAP7_MACROS
-f rtl/common/kap_common.f
rtl/common/kap_ram_sp_macro.v
rtl/common/kap_ram_1r1w_macro.v
