# make pnr: each unit through the OpenROAD flow to its final report, then one table of the
# results. UNIT=name runs one unit, for example make pnr UNIT=msg_unit.

PNR_CORES ?= 4

PNR_SIZES_default := TCL_PORTS=4 TCL_DATA_BITS=512 TCL_TAGS=256 TCL_BUFFER_KIB=64 TCL_AXI_ID_BITS=8
PNR_SIZES_min := TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4
PNR_VARIANT_default := p4_d512_t256_b64_i8
PNR_VARIANT_min := p1_d256_t32_b8_i4

# Units, smallest first, and the sizes each is laid out at
PNR_UNITS := msg_unit err_log dma_master ob_read ib_engine regs cpl_reasm ob_write rx_parser \
	ob_order host_frontend p2p_router
PNR_SIZE_msg_unit := default
PNR_SIZE_err_log := default
PNR_SIZE_regs := default
PNR_SIZE_ob_write := min
PNR_SIZE_rx_parser := min
PNR_SIZE_ib_engine := default
PNR_SIZE_ob_read := default
PNR_SIZE_dma_master := default
PNR_SIZE_cpl_reasm := min
PNR_SIZE_ob_order := min
PNR_SIZE_host_frontend := min
PNR_SIZE_p2p_router := min

UNIT ?= $(PNR_UNITS)

pnr_variant = tcl_$(1)_$(PNR_VARIANT_$(PNR_SIZE_$(1)))
pnr_make = $(MAKE) --no-print-directory -C $(ORFS_BUILD) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ORFS_ROOT)/syn/orfs/config.mk NUM_CORES=$(PNR_CORES) \
	TCL_UNIT=tcl_$(1) $(PNR_SIZES_$(PNR_SIZE_$(1))) finish

.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		{ echo "pnr: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@$(foreach unit,$(UNIT),test -n "$(PNR_SIZE_$(unit))" || \
		{ echo "pnr: no unit named $(unit)"; exit 1; };)
	mkdir -p $(ORFS_BUILD)
	status=0; \
	$(foreach unit,$(UNIT),$(call pnr_make,$(unit)) || status=1;) \
	$(PYTHON) syn/orfs/pnr_report.py $(ORFS_BUILD) \
		$(foreach unit,$(UNIT),$(call pnr_variant,$(unit))) || status=1; \
	exit $$status
