# RAM MACROS
# Register files of the platform that agc_ram_1r1w is built from, and SRAMs that no wrapper
# uses at present.
RAM_MACROS = fakeregfile_32x46 fakeregfile_64x64 \
             fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
