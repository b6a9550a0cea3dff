# Stream path: ingress framing and egress rounding

INGRESS_FILES := rtl/lm_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_skid.sv rtl/lm_ingress_fifo.sv \
  rtl/lm_ingress.sv dv/tb/tb_lm_ingress.sv

TESTS += ingress_random
ingress_random_KIND := sv
ingress_random_TOP := tb_lm_ingress
ingress_random_FILES := $(INGRESS_FILES)
ingress_random_ARGS := +seed=1 +name=ingress_random

TESTS += ingress_macros
ingress_macros_KIND := sv
ingress_macros_TOP := tb_lm_ingress
ingress_macros_FILES := dv/tb/lm_macros.f $(INGRESS_FILES)
ingress_macros_ARGS := +seed=2 +name=ingress_macros

# Jobs of one or two REs and long issue holds, so the walk meets entries that still hold their old job
TESTS += ingress_ring
ingress_ring_KIND := sv
ingress_ring_TOP := tb_lm_ingress
ingress_ring_FILES := $(INGRESS_FILES)
ingress_ring_ARGS := +seed=4 +ring +name=ingress_ring

# Long uplink and downlink streams with the sequencer issuing one beat per cycle after a full FIFO
TESTS += ingress_rate
ingress_rate_KIND := sv
ingress_rate_TOP := tb_lm_ingress
ingress_rate_FILES := $(INGRESS_FILES)
ingress_rate_ARGS := +seed=3 +rate +name=ingress_rate

# Stale beats on the input that the waiting job does not read flag the next job of that input
TESTS += ingress_other
ingress_other_KIND := sv
ingress_other_TOP := tb_lm_ingress
ingress_other_FILES := $(INGRESS_FILES)
ingress_other_ARGS := +seed=5 +other +name=ingress_other

EGRESS_FILES := rtl/lm_pkg.sv rtl/lm_ram_1r1w.sv rtl/lm_fifo.sv rtl/lm_egress.sv dv/tb/tb_lm_egress.sv

TESTS += egress_random
egress_random_KIND := sv
egress_random_TOP := tb_lm_egress
egress_random_FILES := $(EGRESS_FILES)
egress_random_CSRC := dv/model/lm_model.cpp
egress_random_CFLAGS := -Idv/model
egress_random_ARGS := +seed=1 +results=6000 +name=egress_random

TESTS += egress_macros
egress_macros_KIND := sv
egress_macros_TOP := tb_lm_egress
egress_macros_FILES := dv/tb/lm_macros.f $(EGRESS_FILES)
egress_macros_CSRC := dv/model/lm_model.cpp
egress_macros_CFLAGS := -Idv/model
egress_macros_ARGS := +seed=2 +results=2000 +name=egress_macros

# Sequencer with behavioural neighbours: reused tags, short and missing streams, aborts
SEQ_FILES := rtl/lm_pkg.sv rtl/lm_seq_fetch.sv rtl/lm_seq_tagq.sv rtl/lm_seq_filt.sv rtl/lm_seq.sv \
  dv/tb/tb_lm_seq.sv

TESTS += seq_smoke
seq_smoke_KIND := sv
seq_smoke_TOP := tb_lm_seq
seq_smoke_FILES := $(SEQ_FILES)
seq_smoke_ARGS := +seed=1 +jobs=44 +name=seq_smoke

TESTS += seq_random
seq_random_KIND := sv
seq_random_TOP := tb_lm_seq
seq_random_FILES := $(SEQ_FILES)
seq_random_ARGS := +seed=2 +jobs=160 +name=seq_random

# One 64x16 uplink time block at full input: filter cycles per RE and stalls at block boundaries
TESTS += seq_rate
seq_rate_KIND := sv
seq_rate_TOP := tb_lm_seq
seq_rate_FILES := $(SEQ_FILES)
seq_rate_ARGS := +seed=3 +rate +name=seq_rate

# Two time blocks of narrow blocks at full input: the swap into the next bank is timed like the rest
TESTS += seq_cross
seq_cross_KIND := sv
seq_cross_TOP := tb_lm_seq
seq_cross_FILES := $(SEQ_FILES)
seq_cross_ARGS := +seed=8 +cross +name=seq_cross

# The same block with the issue loop alone pacing the beats inside every block
TESTS += seq_issue
seq_issue_KIND := sv
seq_issue_TOP := tb_lm_seq
seq_issue_FILES := $(SEQ_FILES)
seq_issue_ARGS := +seed=4 +issue +name=seq_issue

# Random jobs with the egress output stopped until every credit is spent
TESTS += seq_credit
seq_credit_KIND := sv
seq_credit_TOP := tb_lm_seq
seq_credit_FILES := $(SEQ_FILES)
seq_credit_ARGS := +seed=5 +jobs=48 +credit_hold +name=seq_credit

# Jobs at M = 64, three in four on the downlink: both passes of every downlink RE, a credit for each
TESTS += seq_wide
seq_wide_KIND := sv
seq_wide_TOP := tb_lm_seq
seq_wide_FILES := $(SEQ_FILES)
seq_wide_ARGS := +seed=6 +jobs=48 +wide +name=seq_wide

# The same jobs with the egress output stopped, so first passes wait on one credit and resume
TESTS += seq_wide_credit
seq_wide_credit_KIND := sv
seq_wide_credit_TOP := tb_lm_seq
seq_wide_credit_FILES := $(SEQ_FILES)
seq_wide_credit_ARGS := +seed=7 +jobs=48 +wide +credit_hold +name=seq_wide_credit

# Aborts that land while a job's first RE waits at the head, some in the cycle its full bank opens
TESTS += seq_abort_head
seq_abort_head_KIND := sv
seq_abort_head_TOP := tb_lm_seq
seq_abort_head_FILES := $(SEQ_FILES)
seq_abort_head_ARGS := +seed=9 +jobs=160 +abort_head +name=seq_abort_head
