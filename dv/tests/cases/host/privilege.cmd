# Global page writes need PPROT[0]; client pages take any PPROT

# UNPRIVILEGED GLOBAL WRITES ARE REFUSED AND CHANGE NOTHING
apb_write 0x000c 1 1 0
apb_read  0x000c 0
apb_write 0x0010 0x200 1 0
apb_read  0x0010 128
apb_write 0x0014 0xf 1 2
apb_read  0x0014 0
apb_write 0x0020 5 1 0
apb_read  0x0020 1
apb_write 0x002c 9 1 6
apb_read  0x002c 1
apb_write 0x0100 10 1 0
apb_write 0x0104 20 1 0
apb_write 0x0108 0x10000 1 4
apb_write 0x010c 0 1 0
apb_write 0x0110 0x1ffff 1 0
apb_write 0x0114 0 1 2
apb_read  0x0100 0
apb_read  0x0104 127
apb_read  0x0108 0
apb_read  0x0110 0
apb_write 0x0018 0 1 0
apb_read  0x0200 0
apb_read  0x0204 127
apb_read  0x0208 0
apb_read  0x0210 0

# PRIVILEGED WRITES ARE TAKEN WHATEVER THE OTHER PPROT BITS
apb_write 0x0010 0x100 0 1
apb_read  0x0010 0x100
apb_write 0x0020 3 0 3
apb_read  0x0020 3
apb_write 0x0024 4 0 5
apb_read  0x0024 4
apb_write 0x0028 5 0 7
apb_read  0x0028 5

# a refused commit leaves the committed partition as it was
apb_write 0x0108 0x10000
apb_write 0x0110 0x1ffff
apb_write 0x0018 0 1 0
apb_read  0x0208 0
apb_read  0x0210 0
apb_write 0x0018 0 0 1
apb_read  0x0208 0x10000
apb_read  0x0210 0x1ffff

# CLIENT PAGES DO NOT NEED PPROT[0]
apb_write 0x1030 1 0 0
apb_read  0x1030 1
apb_write 0x2050 0x41000000 0 0
apb_read  0x2050 0x41000000
apb_write 0x3068 0x00000443 0 2
apb_read  0x3068 0x00000443
apb_write 0x4008 0x12345640 0 0
apb_read  0x4008 0x12345640
end
