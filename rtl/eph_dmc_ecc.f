+define+EPH_ECC_BUILD
-f rtl/eph_dmc.f
