+define+ELS_RAM_MACRO
-F ../../unit/bufs/bufs.f
../../macros/fakeregfile_128x64.v
