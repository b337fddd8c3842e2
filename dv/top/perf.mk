# Full-length performance runs of mcq_top, run by make perf. Include after
# dv/top/test.mk, which defines mcq_top_test and the file lists.

PERF_TESTS :=

define mcq_perf_test
PERF_TESTS += $(1)
$(1)_TOP := mcq_top
$(1)_FILES := $(MCQ_TOP_FILES)
$(1)_CPP := $(MCQ_TOP_CPP)
$(1)_DEFINES := MCQ_NUM_PORTS=32
$(1)_BUILD := top32
$(1)_ARGS := +test=$(1) $(2)
$(1)_TIMEOUT := 14400
endef

# Mean total queue against 5*N*load/(2*(1-load)) and five times the OQ model
$(foreach n,4 8 16 32,$(foreach l,50 80 90,$(eval $(call mcq_perf_test,perf_queue_n$(n)_l0$(l),+seed=perf_queue_n$(n)_l0$(l) +ports=$(n) +load=0.$(l) +slots=50000 +zero_samples=4))))

# Delivered throughput at load 0.95 over 200,000 slots
$(foreach p,uniform diagonal hotspot,$(eval $(call mcq_perf_test,perf_tput_$(p),+seed=perf_tput_$(p) +pattern=$(p) +slots=200000 +watchdog=4000000)))

# Delivered throughput at load 0.95 with multicast cells mixed into the diagonal and hot-spot patterns
$(foreach m,25 50,$(eval $(call mcq_perf_test,perf_tput_diagonal_mc$(m),+seed=perf_tput_diagonal_mc$(m) +pattern=diagonal +mcast=0.$(m) +slots=200000 +watchdog=4000000)))
$(eval $(call mcq_perf_test,perf_tput_hotspot_mc,+seed=perf_tput_hotspot_mc +pattern=hotspot +mcast=0.25 +slots=200000 +watchdog=4000000))

# The same queue and throughput runs with the queue-proportional starter
$(foreach l,50 80 90,$(eval $(call mcq_perf_test,perf_queue_n32_l0$(l)_qps,+seed=perf_queue_n32_l0$(l)_qps +ports=32 +load=0.$(l) +slots=50000 +zero_samples=4 +starter=qps)))
$(foreach p,uniform diagonal hotspot,$(eval $(call mcq_perf_test,perf_tput_$(p)_qps,+seed=perf_tput_$(p)_qps +pattern=$(p) +slots=200000 +watchdog=4000000 +starter=qps)))

# Zero-load latency of every one of the 1,024 pairs
$(eval $(call mcq_perf_test,latency_all_pairs,+seed=latency_every_pair))

# The queue and throughput runs on the 8-port build, which simulates several times faster
define mcq_perf_test8
PERF_TESTS += $(1)
$(1)_TOP := mcq_top
$(1)_FILES := $(MCQ_TOP_FILES)
$(1)_CPP := $(MCQ_TOP_CPP)
$(1)_DEFINES := MCQ_NUM_PORTS=8
$(1)_BUILD := top8
$(1)_ARGS := +test=$(1) $(2)
$(1)_TIMEOUT := 14400
endef
$(foreach n,4 8,$(foreach l,50 80 90,$(eval $(call mcq_perf_test8,perf_queue_p8_n$(n)_l0$(l),+seed=perf_queue_p8_n$(n)_l0$(l) +ports=$(n) +load=0.$(l) +slots=50000 +zero_samples=4))))
$(foreach l,80 90,$(eval $(call mcq_perf_test8,perf_queue_p8_n8_l0$(l)_qps,+seed=perf_queue_p8_n8_l0$(l)_qps +ports=8 +load=0.$(l) +slots=50000 +zero_samples=4 +starter=qps)))
$(foreach p,uniform diagonal hotspot,$(eval $(call mcq_perf_test8,perf_tput_p8_$(p),+seed=perf_tput_p8_$(p) +pattern=$(p) +slots=200000 +watchdog=4000000)))
$(eval $(call mcq_perf_test8,perf_tput_p8_uniform_qps,+seed=perf_tput_p8_uniform_qps +pattern=uniform +slots=200000 +watchdog=4000000 +starter=qps))
