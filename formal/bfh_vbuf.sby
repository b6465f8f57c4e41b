[tasks]
report reports
outputs beats
small_report small reports
small_outputs small beats
bounded
cover
small_bounded small
small_cover small

[options]
reports: mode prove
beats: mode prove
bounded: mode bmc
bounded: depth 13
cover: mode cover
cover: depth 10
small_bounded: mode bmc
small_bounded: depth 16
small_cover: mode cover
small_cover: depth 14
multiclock off

[engines]
reports: abc pdr
beats: abc pdr
bounded: abc bmc3
cover: smtbmc yices
small_bounded: abc bmc3
small_cover: smtbmc yices

[script]
# The plaintext banks are cut to free read data, because no property reads a
# beat's value. The front slots still take the first message's length from
# the free data, so every length is covered.
# The report checks (report_true, early_true, failed_dropped, sent_passed)
# are proved alone, and the beat checks take them as given. Neither decides.
# abc pdr gave no result on the report checks in 15 minutes at four slots and
# 10 minutes at two, and on the beat checks in 5 minutes at four slots and 20
# minutes at two. The bounded runs therefore gate. At four slots depth 13
# takes 80 s, and step 13 was still open 3.8 minutes after step 12 closed.
# At two slots a passed packet leaves from the slot of a failed one at step 13
# (small_cover), so depth 16 runs past a whole reuse of a slot.
~small: read_slang -DSYNTHESIS -DFORMAL bfh_pkg.sv bfh_fifo.sv bfh_ram_1r1w.sv bfh_verdict_report.sv bfh_verdict_engine.sv bfh_verdict_front.sv bfh_verdict_buf.sv bfh_vbuf_props.sv bfh_vbuf_fv.sv --top bfh_vbuf_fv
small: read_slang -DSYNTHESIS -DFORMAL -G Packets=2 -G Beats=8 bfh_pkg.sv bfh_fifo.sv bfh_ram_1r1w.sv bfh_verdict_report.sv bfh_verdict_engine.sv bfh_verdict_front.sv bfh_verdict_buf.sv bfh_vbuf_props.sv bfh_vbuf_fv.sv --top bfh_vbuf_fv
prep -flatten -top bfh_vbuf_fv
cutpoint w:u_vbuf.bank_data
# A task that lost its properties to a renamed check must not pass.
reports: chformal -assert -remove c:*out_sent c:*out_passed %u
beats: chformal -assert -assert2assume c:*report_true c:*early_true c:*failed_dropped c:*sent_passed %u %u %u
reports: select -assert-min 4 t:$check r:FLAVOR=assert %i
bounded: select -assert-min 6 t:$check r:FLAVOR=assert %i
beats: select -assert-min 2 t:$check r:FLAVOR=assert %i
cover: chformal -cover -remove c:*cover_reuse
cover: select -assert-min 3 t:$check r:FLAVOR=cover %i
small_bounded: select -assert-min 6 t:$check r:FLAVOR=assert %i
small_cover: select -assert-min 4 t:$check r:FLAVOR=cover %i
opt_clean

[files]
../rtl/bfh_pkg.sv
../rtl/common/bfh_fifo.sv
../rtl/common/bfh_ram_1r1w.sv
../rtl/units/bfh_verdict_report.sv
../rtl/units/bfh_verdict_engine.sv
../rtl/units/bfh_verdict_front.sv
../rtl/units/bfh_verdict_buf.sv
bfh_vbuf_props.sv
bfh_vbuf_fv.sv
