# ============================================================================
# upload.mk : top-level cases of uploads and the stage-time measurement
# ============================================================================

UPLOAD_CASES        := $(call read_cases,test-top-upload)
UPLOAD_PUBLIC_CASES := $(call top_public_cases,test-top-upload)
UPLOAD_BINARY       := $(BUILD)/top/tb_upload/tb_upload
UPLOAD_PLAIN_BINARY := $(BUILD)/top/tb_upload_plain/tb_upload_plain
UPLOAD_HARNESS      := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                       dv/model/brn_model_scrub.cpp dv/model/brn_model_tlm.cpp

test-top-upload_TOP     = brn_top
test-top-upload_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-upload_SOURCES = dv/top/tb_upload.cpp $(UPLOAD_HARNESS)
test-top-upload_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

# The meeting cases watch nets of brn_top itself.
$(eval $(call top_binary,tb_upload,public,$(UPLOAD_HARNESS)))
$(eval $(call top_binary,tb_upload_plain,plain,$(UPLOAD_HARNESS) verilated_vpi,,tb_upload))

# The reload meeting plants upsets in a table memory.
UPLOAD_RELOAD_CASES := $(call read_cases,test-top-upload-reload)

test-top-upload-reload_TOP     = brn_top
test-top-upload-reload_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-upload-reload_SOURCES = dv/top/tb_upload_reload.cpp $(UPLOAD_HARNESS)
test-top-upload-reload_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

$(eval $(call top_binary,tb_upload_reload,public,$(UPLOAD_HARNESS),names))

.PHONY: build-test-top-upload test-top-upload test-top-upload-plain measure-stage build-test-top-upload-reload \
        test-top-upload-reload

build-test-top-upload: $(UPLOAD_BINARY) $(UPLOAD_PLAIN_BINARY)

test-top-upload-plain: $(UPLOAD_PLAIN_BINARY)
	$(call top_run,tb_upload_plain,$(UPLOAD_CASES),test-top-upload-plain,)

test-top-upload: build-test-top-upload
	$(call top_run_plain,test-top-upload)
	$(call top_run,tb_upload,$(UPLOAD_PUBLIC_CASES),test-top-upload,,$(BUILD)/test/test-top-upload-plain)

build-test-top-upload-reload: $(BUILD)/top/tb_upload_reload/tb_upload_reload

test-top-upload-reload: build-test-top-upload-reload
	$(call top_run,tb_upload_reload,$(UPLOAD_RELOAD_CASES),test-top-upload-reload,+names=$(BUILD)/top/tb_upload_reload/names.txt)

# Outside make test: the stage of a full image at the reset value of SPI_DIV.
measure-stage: $(UPLOAD_PLAIN_BINARY)
	$(call top_run,tb_upload_plain,measure_stage_time,measure-stage,)

TOP_TESTS += test-top-upload test-top-upload-reload
