# DLL settling error near zero Doppler, weighted replica against a hard-limited one
TESTS += bias_zero_doppler
bias_zero_doppler_FILES := dv/unit/bias/files.f
bias_zero_doppler_TOP := tb_bias
bias_zero_doppler_SEED := 1
