+define+KD_P=128
-f rtl/kd_units.f
