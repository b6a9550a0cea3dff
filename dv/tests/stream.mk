# Stream path: ingress framing and egress rounding

INGRESS_FILES := rtl/lm_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_skid.sv rtl/lm_ingress_fifo.sv \
  rtl/lm_ingress.sv dv/tb/tb_lm_ingress.sv

INGRESS_TESTS := ingress_random ingress_macros ingress_ring ingress_rate ingress_other ingress_abort \
  ingress_reset
TESTS += $(INGRESS_TESTS)
ingress_random_ARGS := +seed=1 +name=ingress_random
ingress_macros_ARGS := +seed=2 +name=ingress_macros
# Jobs of one or two REs and long issue holds, so the walk meets entries that still hold their old job
ingress_ring_ARGS := +seed=4 +ring +name=ingress_ring
# Long uplink and downlink streams with the sequencer issuing one beat per cycle after a full FIFO
ingress_rate_ARGS := +seed=3 +rate +name=ingress_rate
# Stale beats on the input that the waiting job does not read flag the next job of that input
ingress_other_ARGS := +seed=5 +other +name=ingress_other
# Aborts in the seek, in the stream and in the queue, with late streams before and after the reuse
ingress_abort_ARGS := +seed=6 +abort +name=ingress_abort
# A reset of one edge in mid-traffic, then a new run of random jobs
ingress_reset_ARGS := +seed=7 +reset +name=ingress_reset
$(foreach t,$(INGRESS_TESTS),$(eval $(t)_KIND := sv)$(eval $(t)_TOP := tb_lm_ingress)$(eval $(t)_FILES := $(INGRESS_FILES)))
ingress_macros_FILES := dv/tb/lm_macros.f $(INGRESS_FILES)

EGRESS_FILES := rtl/lm_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_egress.sv dv/tb/tb_lm_egress.sv

EGRESS_TESTS := egress_random egress_macros
TESTS += $(EGRESS_TESTS)
egress_random_ARGS := +seed=1 +results=6000 +name=egress_random
egress_macros_ARGS := +seed=2 +results=2000 +name=egress_macros
$(foreach t,$(EGRESS_TESTS),$(eval $(t)_KIND := sv)$(eval $(t)_TOP := tb_lm_egress)$(eval $(t)_FILES := $(EGRESS_FILES))\
  $(eval $(t)_CSRC := dv/model/lm_model.cpp)$(eval $(t)_CFLAGS := -Idv/model))
egress_macros_FILES := dv/tb/lm_macros.f $(EGRESS_FILES)

# Sequencer with behavioural neighbours: reused tags, short and missing streams, aborts
SEQ_FILES := rtl/lm_pkg.sv rtl/lm_seq_fetch.sv rtl/lm_seq_tagq.sv rtl/lm_seq_filt.sv rtl/lm_seq.sv \
  dv/tb/tb_lm_seq.sv

SEQ_TESTS := seq_smoke seq_random seq_rate seq_cross seq_issue seq_credit seq_wide seq_wide_credit \
  seq_abort_head
TESTS += $(SEQ_TESTS)
seq_smoke_ARGS := +seed=1 +jobs=44 +name=seq_smoke
seq_random_ARGS := +seed=2 +jobs=160 +name=seq_random
# One 64x16 uplink time block at full input: filter cycles per RE and stalls at block boundaries
seq_rate_ARGS := +seed=3 +rate +name=seq_rate
# Two time blocks of narrow blocks at full input: the swap into the next bank is timed like the rest
seq_cross_ARGS := +seed=8 +cross +name=seq_cross
# The same block with the issue loop alone pacing the beats inside every block
seq_issue_ARGS := +seed=4 +issue +name=seq_issue
# Random jobs with the egress output stopped until every credit is spent
seq_credit_ARGS := +seed=5 +jobs=48 +credit_hold +name=seq_credit
# Jobs at M = 64, three in four on the downlink: both passes of every downlink RE, a credit for each
seq_wide_ARGS := +seed=6 +jobs=48 +wide +name=seq_wide
# The same jobs with the egress output stopped, so first passes wait on one credit and resume
seq_wide_credit_ARGS := +seed=7 +jobs=48 +wide +credit_hold +name=seq_wide_credit
# Aborts that land while a job's first RE waits at the head, some in the cycle its full bank opens
seq_abort_head_ARGS := +seed=9 +jobs=160 +abort_head +name=seq_abort_head
$(foreach t,$(SEQ_TESTS),$(eval $(t)_KIND := sv)$(eval $(t)_TOP := tb_lm_seq)$(eval $(t)_FILES := $(SEQ_FILES)))
