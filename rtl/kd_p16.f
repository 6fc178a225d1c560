+define+KD_P=16
-f rtl/kd_units.f
