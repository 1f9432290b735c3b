# Address decode: unmapped offsets, pages past the last client, read-only
# registers and write-only reads

# UNMAPPED GLOBAL OFFSETS
apb_read  0x001c 0 0 1
apb_write 0x001c 1 1
apb_read  0x0030 0 0 1
apb_write 0x0030 1 1
apb_read  0x00fc 0 0 1
apb_read  0x0118 0 0 1
apb_write 0x011c 1 1
apb_read  0x0178 0 0 1
apb_read  0x0180 0 0 1
apb_read  0x0218 0 0 1
apb_write 0x021c 1 1
apb_read  0x0280 0 0 1
apb_read  0x0ffc 0 0 1
apb_write 0x0ffc 1 1

# UNMAPPED CLIENT OFFSETS
apb_read  0x106c 0 0 1
apb_write 0x106c 1 1
apb_read  0x1100 0 0 1
apb_read  0x2ffc 0 0 1
apb_write 0x3070 1 1
apb_read  0x4080 0 0 1

# PAGES PAST THE LAST CLIENT
apb_read  0x5000 0 0 1
apb_write 0x5000 1 1
apb_read  0x5030 0 0 1
apb_write 0x600c 1 1
apb_read  0x7000 0 0 1
apb_write 0x7068 1 1

# ONLY PADDR[14:0] IS DECODED
apb_read  0x8000 0x4f564601
apb_read  0x00018000 0x4f564601
apb_read  0x80001050 0x41800000

# READ-ONLY REGISTERS REFUSE WRITES AND KEEP THEIR VALUE
apb_write 0x0000 0 1
apb_write 0x0004 0 1
apb_write 0x0008 0 1
apb_read  0x0000 0x4f564601
apb_read  0x0008 0x04000200
apb_write 0x0200 5 1
apb_write 0x0204 6 1
apb_write 0x0208 0x1000 1
apb_write 0x020c 1 1
apb_write 0x0210 0x2000 1
apb_write 0x0214 1 1
apb_write 0x0260 0 1
apb_read  0x0200 0
apb_read  0x0204 127
apb_read  0x0208 0
apb_read  0x020c 0
apb_read  0x0210 0
apb_read  0x0214 0
apb_read  0x0260 384
apb_write 0x1004 0xffffffff 1
apb_write 0x1010 1 1
apb_write 0x1014 1 1
apb_write 0x1018 1 1
apb_write 0x101c 1 1
apb_write 0x1020 1 1
apb_write 0x1024 1 1
apb_write 0x1034 1 1
apb_write 0x1038 1 1
apb_write 0x103c 1 1
apb_write 0x4034 1 1
apb_read  0x1004 0
apb_read  0x1010 0
apb_read  0x1034 0
apb_read  0x1038 0
apb_read  0x103c 0

# WRITE-ONLY REGISTERS READ ZERO
apb_read  0x0018 0
apb_read  0x1028 0
apb_read  0x4028 0

# REFUSED VALUES
apb_write 0x0010 0 1
apb_read  0x0010 128
apb_write 0x0010 0x40
apb_read  0x0010 0x40
apb_write 0x0024 0 1
apb_read  0x0024 1
apb_write 0x0024 15
apb_read  0x0024 15
apb_write 0x002c 7
apb_read  0x002c 7
apb_write 0x002c 0 1
apb_read  0x002c 7
end
