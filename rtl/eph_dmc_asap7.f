+define+EPH_ASAP7_MACROS
-f rtl/eph_dmc.f
rtl/common/eph_ram_asap7.sv
