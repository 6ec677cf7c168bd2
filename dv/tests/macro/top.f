+define+ELS_RAM_MACRO
-F ../top/files.f
../../macros/fakeregfile_128x64.v
