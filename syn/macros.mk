# RAM MACROS
# Register files of the platform that agc_ram_1r1w is built from.
RAM_MACROS = fakeregfile_32x46 fakeregfile_64x64
