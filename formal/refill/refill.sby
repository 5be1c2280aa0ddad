[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang rh_pkg.sv rh_fetch_sched.sv rh_fetch_issue_model.sv rh_fetch_sched_books.sv rh_fetch_sched_harness.sv --top rh_fetch_sched_harness
prep -top rh_fetch_sched_harness

[files]
../../rtl/common/rh_pkg.sv
../../rtl/fetch/rh_fetch_sched.sv
rh_fetch_issue_model.sv
rh_fetch_sched_books.sv
rh_fetch_sched_harness.sv
