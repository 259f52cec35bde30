# Proofs of the asynchronous FIFO with two free clocks: no overflow or underflow, conservative
# flags, words out in the order written, Gray pointers one bit per edge of their own clock.
# d*_s*: DEPTH and SYNC_STAGES of the task; cov_*: full, empty after full and pointer wrap are
# reachable. DEPTH 8 (WIDTH 1, SYNC_STAGES 2) took about 37 minutes with this harness, too long
# for CI, and is not a task here. Paths are relative to the repository root.
# Tasks are listed longest first (sby starts them in list order): d4_s3 takes 13 to 18 CPU
# minutes, d4_s2 about 5, d2_s2 about 1, a cover task a few seconds.
[tasks]
d4_s3 prove p_d4_s3
d4_s2 prove p_d4_s2
d2_s2 prove p_d2_s2
cov_d2_s3 cover p_d2_s3
cov_d4_s2 cover p_d4_s2

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 60
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[file params.f]
p_d4_s2: -G WIDTH=2 -G DEPTH=4 -G SYNC_STAGES=2
p_d2_s2: -G WIDTH=2 -G DEPTH=2 -G SYNC_STAGES=2
p_d4_s3: -G WIDTH=2 -G DEPTH=4 -G SYNC_STAGES=3
p_d2_s3: -G WIDTH=2 -G DEPTH=2 -G SYNC_STAGES=3

[script]
read_slang -f rtl/lib.f -f params.f ucs_lib_async_fifo_props.sv --top ucs_lib_async_fifo_props
prep -top ucs_lib_async_fifo_props

[files]
rtl rtl
formal/ucs_lib_async_fifo_props.sv
