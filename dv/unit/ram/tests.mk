# RAM wrappers on the macro path

TESTS += ram_tiles
ram_tiles_FILES := dv/unit/ram/files.f
ram_tiles_TOP := tb_ram_tiles
ram_tiles_ARGS := +macro_models=80
ram_tiles_SEED := 1

# copies of the read address, each reading its own group of macro rows
TESTS += ram_tiles_copies
ram_tiles_copies_FILES := dv/unit/ram/files_copies.f
ram_tiles_copies_TOP := tb_ram_copies
ram_tiles_copies_ARGS := +macro_models=44
ram_tiles_copies_SEED := 2
