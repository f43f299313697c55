+define+EPH_ECC_BUILD
-f rtl/eph_dmc_asap7.f
