+incdir+dv/unit/vcbuf
