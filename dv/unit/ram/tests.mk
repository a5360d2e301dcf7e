# RAM wrappers on the macro path

TESTS += ram_tiles
ram_tiles_FILES := dv/unit/ram/files.f
ram_tiles_TOP := tb_ram_tiles
ram_tiles_ARGS := +macro_models=80
ram_tiles_SEED := 1
