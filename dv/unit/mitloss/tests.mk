# Mitigation figures on the reference model

# fast chain against the model's chain, a CW found and held, noise alone, DME blanked
TESTS += mit_figures_check
mit_figures_check_FILES := dv/unit/mitloss/files.f
mit_figures_check_TOP := tb_mitloss
mit_figures_check_SEED := 1
mit_figures_check_TIMEOUT := 900

# Outside CI: every figure on scenarios of 200 to 300 ms, both chains, both bands
# (12 minutes at JOBS=8 on a shared machine)
MIT_FIGURES_OUT ?= build/mit-figures

.PHONY: mit-figures

mit-figures:
	@PYTHONPATH=dv/model $(PYTHON) -m cpg_model.mitloss figures --jobs $(JOBS) --out $(abspath $(MIT_FIGURES_OUT))
