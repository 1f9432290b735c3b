# Smallest build (one client, 64 tracks, 256 detections): sizes, reset
# partition, pages and commits of clients that are not built, range limits
# at this size. An empty frame gets 2,700 cycles, the frame bound of the
# specification for one client with default weight and quantum.
seed 21
axi_latency 0 3
axi_stall 15

# SIZES AND RESET PARTITION
apb_read  0x0000 0x4f564601
apb_read  0x0004 0x00000801 0x0000ff0f
apb_read  0x0008 0x01000040
apb_read  0x0200 0
apb_read  0x0204 63
apb_read  0x0208 0
apb_read  0x0210 0
apb_read  0x0100 0
apb_read  0x0104 63
apb_read  0x0020 1
apb_read  0x1068 0x00000332

# PAGES OF CLIENTS THAT ARE NOT BUILT
apb_read  0x2000 0 0 1
apb_write 0x2000 1 1
apb_read  0x2004 0 0 1
apb_write 0x200c 0 1
apb_read  0x3050 0 0 1
apb_write 0x3030 1 1
apb_read  0x4000 0 0 1
apb_write 0x4068 0x332 1
apb_read  0x5000 0 0 1

# COMMITS OF CLIENTS THAT ARE NOT BUILT
apb_write 0x0018 1 1
apb_write 0x0018 2 1
apb_write 0x0018 3 1

# SLOT RANGE LIMIT AT 64 TRACKS
apb_write 0x0100 0
apb_write 0x0104 64
apb_write 0x0108 0x10000
apb_write 0x010c 0
apb_write 0x0110 0x1ffff
apb_write 0x0114 0
apb_write 0x0018 0 1
apb_read  0x0204 63
apb_read  0x0208 0
apb_write 0x0100 63
apb_write 0x0104 63
apb_write 0x0018 0
apb_read  0x0200 63
apb_read  0x0204 63
apb_read  0x0208 0x10000
apb_write 0x0100 0
apb_write 0x0104 63
apb_write 0x0018 0
apb_read  0x0200 0
apb_read  0x0204 63

# DESCRIPTORS
# 0x10000 empty, 0x10040 DET_COUNT 257, 0x10080 OUT_CAP 65, 0x100C0 OUT_CAP 64
mem 0x10000 0x000000a04f560001
mem 0x10008 0x0000000000011000
mem 0x10018 0x0000000000012000
mem 0x10020 0x3f8000003dcccccd
mem 0x10040 0x000000a14f560001
mem 0x10048 0x0000000000011000
mem 0x10050 0x0000000000000101
mem 0x10058 0x0000000000012000
mem 0x10060 0x3f8000003dcccccd
mem 0x10080 0x000000a24f560001
mem 0x10088 0x0000000000011000
mem 0x10090 0x0000004100000000
mem 0x10098 0x0000000000012000
mem 0x100a0 0x3f8000003dcccccd
mem 0x100c0 0x000000a34f560001
mem 0x100c8 0x0000000000011000
mem 0x100d0 0x0000004000000000
mem 0x100d8 0x0000000000012000
mem 0x100e0 0x3f8000003dcccccd

apb_write 0x000c 1
apb_write 0x1000 1
apb_write 0x1030 1
collect 0 0
push 0 0x10040
push 0 0x10080
push 0 0x100c0
push 0 0x10000
wait 10800
expect_irq 0 1
apb_read  0x1004 0x1400 0x1773
apb_read  0x1010 0xa1
apb_read  0x1014 0x80000002
apb_read  0x1024 0
apb_write 0x1028 1
apb_read  0x1010 0xa2
apb_read  0x1014 0x80000002
apb_write 0x1028 1
apb_read  0x1010 0xa3
apb_read  0x1014 0x80000000
apb_read  0x1018 0
apb_write 0x1028 1
apb_read  0x1010 0xa0
apb_read  0x1014 0x80000000
apb_write 0x1028 1
apb_write 0x102c 1
wait 2
expect_irq 0 0

# THE COLLECTOR AND A RESET AT THIS SIZE
collect 0 1
push 0 0x10000
wait_compl 0 1 2700
rst 2
apb_read  0x0004 0x00000801 0x0000ff0f
apb_read  0x0204 63
apb_read  0x1038 0
end
