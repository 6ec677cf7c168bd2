-F ../../../rtl/els_psramc.f
-F ../../../rtl/els_psramc_chk.f
