# Test programs for the core models. Include with CASES_OUT set to a build
# folder, then depend on $(CASES_TRACES).

CASES_DIR ?= dv/tests/cases
CASES_OUT ?= build/cases
CASES_CC ?= riscv64-unknown-elf-gcc
CASES_ISS ?= spike
CASES_CFLAGS := -march=rv64ima -mabi=lp64 -mcmodel=medany -O2 -ffreestanding \
  -fno-builtin -fno-tree-loop-distribute-patterns -nostdlib -nostartfiles

# name, source, extra flags
CASES_PROGRAMS := basic sameline conflict stream stream_long io_mix loads raw_store raw_load scatter io_loop
CASES_SRC_basic := basic.c
CASES_SRC_sameline := sameline.c
CASES_SRC_conflict := conflict.c
CASES_SRC_stream := stream.c
CASES_SRC_stream_long := stream.c
CASES_SRC_io_mix := io_mix.c
CASES_SRC_loads := loads.c
CASES_SRC_raw_store := raw.c
CASES_DEF_raw_store := -DSTORE_BYTE=1
CASES_SRC_raw_load := raw.c
CASES_DEF_raw_load := -DSTORE_BYTE=0 -DLOAD_BACK
CASES_SRC_scatter := scatter.c
CASES_SRC_io_loop := io_loop.c
CASES_DEF_stream_long := -DSTREAM_KB=384

# shorter forms of the long programs, for runs whose checks need fewer cycles
CASES_PROGRAMS += scatter_short scatter_150 stream_half
CASES_SRC_scatter_short := scatter.c
CASES_DEF_scatter_short := -DROUNDS=600
CASES_SRC_scatter_150 := scatter.c
CASES_DEF_scatter_150 := -DROUNDS=150
CASES_SRC_stream_half := stream.c
CASES_DEF_stream_half := -DSTREAM_KB=192

# every store of the scatter walk writes bytes that no other store to its address writes
CASES_PROGRAMS += scatter_unique
CASES_SRC_scatter_unique := scatter.c
CASES_DEF_scatter_unique := -DUNIQUE_VALUES

# each new line of the conflict set read back by its owner while it is open
CASES_PROGRAMS += conflict_load
CASES_SRC_conflict_load := conflict.c
CASES_DEF_conflict_load := -DLOAD_BACK

# the conflict set with about 80 register-only instructions between stores
CASES_PROGRAMS += conflict_spaced
CASES_SRC_conflict_spaced := conflict.c
CASES_DEF_conflict_spaced := -DSPACING=16

# device accesses, atomics and interrupts
CASES_PROGRAMS += io_dev io_denied io_doorbell io_setfill irq_traffic
CASES_PROGRAMS += io_amo io_amo_shared io_lrsc io_lrsc_shared io_race io_spinlock
CASES_SRC_io_dev := io_dev.c
CASES_SRC_io_denied := io_dev.c
CASES_DEF_io_denied := -DIO_DENIED -DROUNDS=8

# a device read and the first store after a device write, each some instructions into its epoch
CASES_PROGRAMS += io_dev_front
CASES_SRC_io_dev_front := io_dev.c
CASES_DEF_io_dev_front := -DFRONT -DROUNDS=16
CASES_SRC_io_doorbell := io_doorbell.c
CASES_SRC_io_setfill := io_setfill.c
CASES_SRC_irq_traffic := irq_traffic.c
CASES_SRC_io_amo := io_amo.c
CASES_SRC_io_amo_shared := io_amo.c
CASES_DEF_io_amo_shared := -DAMO_SHARED
CASES_SRC_io_lrsc := io_lrsc.c
CASES_SRC_io_lrsc_shared := io_lrsc.c
CASES_DEF_io_lrsc_shared := -DAMO_SHARED
CASES_SRC_io_race := io_race.c
CASES_SRC_io_spinlock := io_spinlock.c

# atomics and store-conditionals right behind a store to their line
CASES_PROGRAMS += gather_atomic
CASES_SRC_gather_atomic := gather_atomic.c

# one request of the I/O unit's head at a fixed count: wrap device reads, a load behind a
# shared load-reserved, and a store-conditional after load-reserveds of both region kinds
CASES_PROGRAMS += io_head_wrap io_head_lr io_head_sc_shared io_head_sc_private
CASES_SRC_io_head_wrap := io_head.c
CASES_DEF_io_head_wrap := -DHEAD_WRAP
CASES_SRC_io_head_lr := io_head.c
CASES_DEF_io_head_lr := -DHEAD_LR
CASES_SRC_io_head_sc_shared := io_head.c
CASES_DEF_io_head_sc_shared := -DHEAD_X_SHARED
CASES_SRC_io_head_sc_private := io_head.c

# error accounting
CASES_PROGRAMS += ecc_copies
CASES_SRC_ecc_copies := ecc_copies.c

# every pair runs from its own 16 MB window
CASES_PAIRS := 0 1 2 3
CASES_BASE_0 := 0x80000000
CASES_BASE_1 := 0x81000000
CASES_BASE_2 := 0x82000000
CASES_BASE_3 := 0x83000000

define CASES_RULE
$(CASES_OUT)/$(1)_p$(2).elf: $(CASES_DIR)/$(CASES_SRC_$(1)) $(CASES_DIR)/crt.S $(CASES_DIR)/link.ld $(CASES_DIR)/io.h
	@mkdir -p $(CASES_OUT)
	$(CASES_CC) $(CASES_CFLAGS) $(CASES_DEF_$(1)) -T $(CASES_DIR)/link.ld \
	  -Wl,--defsym=eb_base=$(CASES_BASE_$(2)) -o $$@ $(CASES_DIR)/crt.S $(CASES_DIR)/$(CASES_SRC_$(1))

$(CASES_OUT)/$(1)_p$(2).trace: $(CASES_OUT)/$(1)_p$(2).elf $(CASES_DIR)/../../env/commit_trace.py
	$(CASES_ISS) --isa=rv64ima --log-commits $$< 2> $(CASES_OUT)/$(1)_p$(2).log
	python3 $(CASES_DIR)/../../env/commit_trace.py $$< $(CASES_OUT)/$(1)_p$(2).log $$@ \
	  $(CASES_OUT)/$(1)_p$(2).mem
	@rm -f $(CASES_OUT)/$(1)_p$(2).log

CASES_TRACES += $(CASES_OUT)/$(1)_p$(2).trace
endef

$(foreach prog,$(CASES_PROGRAMS),$(foreach pair,$(CASES_PAIRS),$(eval $(call CASES_RULE,$(prog),$(pair)))))

.PHONY: cases
cases: $(CASES_TRACES)
