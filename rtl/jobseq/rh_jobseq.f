rtl/common/rh_pkg.sv
rtl/common/rh_rr_arb.sv
rtl/jobseq/rh_jobseq_mul.sv
rtl/jobseq/rh_jobseq_check.sv
rtl/jobseq/rh_jobseq_plan.sv
rtl/jobseq/rh_jobseq_dispatch.sv
rtl/jobseq/rh_jobseq_report.sv
rtl/jobseq/rh_jobseq.sv
