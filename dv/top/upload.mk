# ============================================================================
# upload.mk : top-level cases of uploads and the stage-time measurement
# ============================================================================

UPLOAD_CASES   := upload_during_traffic_200k upload_corrupt_page upload_latchup_during_swap \
                  upload_reset_during_erase upload_reset_during_program upload_page_buffer_first_tick \
                  upload_buffer_write_during_program upload_refusals upload_stage_while_swap_pending \
                  upload_boundary_at_stage_end upload_stage_and_reboot_same_tick
UPLOAD_BINARY  := $(BUILD)/top/tb_upload/tb_upload
UPLOAD_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                  dv/model/brn_model_scrub.cpp dv/model/brn_model_tlm.cpp
UPLOAD_DEPENDS := dv/top/tb_upload.cpp $(UPLOAD_HARNESS) dv/top/upload.mk \
                  $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h) \
                  $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*.sv $(RTL_ROOT)/include/*.vh $(RTL_ROOT)/*.f $(RTL_ROOT)/*/*.f)

# The meeting cases watch nets of brn_top itself, so only the top level is made public.
UPLOAD_PUBLIC := --public-depth 1 --vpi

test-top-upload_TOP     = brn_top
test-top-upload_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-upload_SOURCES = dv/top/tb_upload.cpp $(UPLOAD_HARNESS)
test-top-upload_FLAGS   = $(TOP_CFLAGS) $(UPLOAD_PUBLIC)

$(UPLOAD_BINARY): $(UPLOAD_DEPENDS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) $(UPLOAD_PUBLIC) $(or $(VERILATE_BUILD),--build -j 3) \
	  --top-module brn_top --Mdir $(dir $@) -o tb_upload \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST) \
	  $(abspath dv/top/tb_upload.cpp $(UPLOAD_HARNESS))

# The reload meeting plants upsets in a table memory, so this build makes every signal
# public; the public names go to names.txt.
UPLOAD_RELOAD_CASES  := upload_reload_during_stage
UPLOAD_RELOAD_DIR    := $(BUILD)/top/tb_upload_reload
UPLOAD_RELOAD_BINARY := $(UPLOAD_RELOAD_DIR)/tb_upload_reload
UPLOAD_RELOAD_DEPENDS := dv/top/tb_upload_reload.cpp $(filter-out dv/top/tb_upload.cpp,$(UPLOAD_DEPENDS))

test-top-upload-reload_TOP     = brn_top
test-top-upload-reload_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-upload-reload_SOURCES = dv/top/tb_upload_reload.cpp $(UPLOAD_HARNESS)
test-top-upload-reload_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

$(UPLOAD_RELOAD_BINARY): $(UPLOAD_RELOAD_DEPENDS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) $(TOP_PUBLIC) $(or $(VERILATE_BUILD),--build -j 3) \
	  --top-module brn_top --Mdir $(dir $@) -o tb_upload_reload \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST) \
	  $(abspath dv/top/tb_upload_reload.cpp $(UPLOAD_HARNESS))
	@grep -oh 'brn_top__DOT__[A-Za-z0-9_]*' $(dir $@)Vbrn_top*.h | sort -u | \
	  sed -e 's/__DOT__/./g' -e 's/__BRA__/[/g' -e 's/__KET__/]/g' > $(dir $@)names.txt

.PHONY: build-test-top-upload test-top-upload measure-stage build-test-top-upload-reload test-top-upload-reload

build-test-top-upload: $(UPLOAD_BINARY)

test-top-upload: build-test-top-upload
	$(call top_run,tb_upload,$(UPLOAD_CASES),test-top-upload,)

build-test-top-upload-reload: $(UPLOAD_RELOAD_BINARY)

test-top-upload-reload: build-test-top-upload-reload
	$(call top_run,tb_upload_reload,$(UPLOAD_RELOAD_CASES),test-top-upload-reload,+names=$(UPLOAD_RELOAD_DIR)/names.txt)

# Outside make test: the stage of a full image at the reset value of SPI_DIV.
measure-stage: build-test-top-upload
	$(call top_run,tb_upload,measure_stage_time,measure-stage,)

TOP_TESTS += test-top-upload test-top-upload-reload
