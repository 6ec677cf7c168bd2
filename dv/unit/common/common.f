+incdir+../../../rtl/include
../../../rtl/common/els_rst_sync.v
