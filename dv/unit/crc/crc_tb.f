+incdir+../../../rtl/include
../../../rtl/collar/cmb_signature_crc.v
tb_signature_crc.sv
