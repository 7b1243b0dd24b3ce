+define+MSL_ASAP7_MACROS
-f rtl/msl_p32.f
