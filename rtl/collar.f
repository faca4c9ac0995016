+incdir+include
collar/cmb_addr_scramble.v
collar/cmb_data_gen.v
collar/cmb_signature_crc.v
collar/cmb_ecc_register.v
collar/cmb_ring_node.v
collar/cmb_compare_desc.v
collar/cmb_ram_collar.v
