# The sample slices and sum trees are the same file in both designs, so they stay black boxes.
[gold]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_regs_pkg.sv rtl/kd_ingest_pkg.sv rtl/kd_ingest_sum.sv rtl/kd_ingest_iq_sample.sv rtl/kd_ingest_iq.sv --top kd_ingest_iq --blackboxed-module kd_ingest_iq_sample --blackboxed-module kd_ingest_sum
hierarchy -top kd_ingest_iq
proc

[gate]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_regs_pkg.sv rtl/kd_ingest_pkg.sv rtl/kd_ingest_sum.sv rtl/kd_ingest_iq_sample.sv rtl/kd_ingest_iq_mutant.sv --top kd_ingest_iq --blackboxed-module kd_ingest_iq_sample --blackboxed-module kd_ingest_sum
hierarchy -top kd_ingest_iq
proc

[strategy pdr]
use sby
engine abc pdr
