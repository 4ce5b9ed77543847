# the job controller at full size (four clusters), with both front ends reduced
# to their allocation, load and release, and cluster, DMA and completion status
# from the inputs: a grant takes only free shadow copies of its own class as one
# run, a start takes exactly the loaded clusters of one job and none that runs,
# an end flushes exactly the running clusters of its job, once, and a release
# returns only clusters its front end was granted; the watchdog counters are
# cut, so a timeout can come in any cycle of a running job
# prove is bounded (smtbmc bmc, depth 11 cycles from reset, the deepest that
# stays near five minutes of CPU time; abc pdr did not converge);
# cover searches to depth 10
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 11
cover: mode cover
cover: depth 10
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I . fb_pkg.sv fb_cmd_pkg.sv fb_cmd_wdog.sv fb_cmd_jobs.sv fb_cmd_jobs_props.sv --top fb_cmd_jobs_props
prep -top fb_cmd_jobs_props
cutpoint w:u_jobs.g_wdog*count_q

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/cmd/fb_cmd_pkg.sv
rtl/cmd/fb_cmd_wdog.sv
rtl/cmd/fb_cmd_jobs.sv
formal/fb_cmd_jobs_props.sv
