# Verilator configuration naming the signals of VPI_SIGNALS (module:signal)
# that the tests read or force. The file is replaced only when the list
# changed, so the model is rebuilt then and not after other edits of the
# Makefile that includes this one.
.PHONY: vpi-config
$(VPI_CONFIG): vpi-config | $(SIM_BUILD)
	@printf '`verilator_config\n' > $@.new
	@$(foreach signal,$(VPI_SIGNALS),printf 'public_flat_rw -module "%s" -var "%s"\n' \
	  '$(word 1,$(subst :, ,$(signal)))' '$(word 2,$(subst :, ,$(signal)))' >> $@.new;)
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@
