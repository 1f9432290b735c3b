# Reset of the whole block in mid-traffic: the bench checks that no AXI
# VALID is driven while rst_ni is low and makes an APB access in the first
# cycle after it rises. Every register returns to its reset value, and the
# block runs normally afterwards with the memory contents kept.
seed 17
axi_latency 200 200

mem 0x10000 0x000000a04f560001
mem 0x10008 0x0000000000011000
mem 0x10018 0x0000000000012000
mem 0x10020 0x3f8000003dcccccd
mem 0x20000 0x000000b04f560001
mem 0x20008 0x0000000000021000
mem 0x20018 0x0000000000022000
mem 0x20020 0x3f8000003dcccccd
apb_write 0x0100 0
apb_write 0x0104 100
apb_write 0x0108 0x10000
apb_write 0x010c 0x0
apb_write 0x0110 0x1ffff
apb_write 0x0114 0x0
apb_write 0x0018 0
apb_write 0x0120 101
apb_write 0x0124 255
apb_write 0x0128 0x20000
apb_write 0x012c 0x0
apb_write 0x0130 0x2ffff
apb_write 0x0134 0x0
apb_write 0x0018 1
apb_write 0x000c 1
apb_write 0x0010 0x40
apb_write 0x0020 6
apb_write 0x1000 1
apb_write 0x2000 1
apb_write 0x1030 1
apb_write 0x2030 1
apb_write 0x1050 0x41000000
apb_write 0x2068 0x00000554
collect 0 0
collect 1 0

# RESET WITH BOTH DESCRIPTOR READS OUTSTANDING
push 0 0x10000
push 1 0x20000
wait 30
apb_read  0x1004 0x001 0x001
rst 3

# RESET VALUES
apb_read  0x000c 0
apb_read  0x0010 128
apb_read  0x0020 1
apb_read  0x0014 0
apb_read  0x0200 0
apb_read  0x0204 127
apb_read  0x0208 0x0
apb_read  0x020c 0x0
apb_read  0x0210 0x0
apb_read  0x0214 0x0
apb_read  0x0220 128
apb_read  0x0224 255
apb_read  0x0228 0x0
apb_read  0x022c 0x0
apb_read  0x0230 0x0
apb_read  0x0234 0x0
apb_read  0x0100 0
apb_read  0x0104 127
apb_read  0x0108 0
apb_read  0x0110 0
apb_read  0x1000 0
apb_read  0x1004 0
apb_read  0x1008 0
apb_read  0x100c 0
apb_read  0x1010 0
apb_read  0x1014 0
apb_read  0x102c 0
apb_read  0x1030 0
apb_read  0x1034 0
apb_read  0x1038 0
apb_read  0x103c 0
apb_read  0x1050 0x41800000
apb_read  0x2000 0
apb_read  0x2004 0
apb_read  0x2068 0x00000332
expect_irq 0 0
expect_irq 1 0

# STALE READ DATA NEVER REACHES THE NEXT FRAME
axi_latency 0 4
axi_stall 30
apb_write 0x0100 0
apb_write 0x0104 127
apb_write 0x0108 0x10000
apb_write 0x010c 0x0
apb_write 0x0110 0x1ffff
apb_write 0x0114 0x0
apb_write 0x0018 0
apb_write 0x000c 1
apb_write 0x1000 1
apb_write 0x1030 1
push 0 0x10000
wait 10400
expect_irq 0 1
apb_read  0x1010 0xa0
apb_read  0x1014 0x80000000
apb_read  0x1038 1

# RESET WITH THE INTERRUPT LINE HIGH, THEN A ONE-CYCLE RESET
rst 2
expect_irq 0 0
apb_read  0x1004 0
apb_read  0x1010 0
rst 1
apb_read  0x0000 0x4f564601
apb_read  0x0208 0

# A CLIENT WORKS AGAIN AFTER THE SECOND RESET
apb_write 0x0120 128
apb_write 0x0124 255
apb_write 0x0128 0x20000
apb_write 0x012c 0x0
apb_write 0x0130 0x2ffff
apb_write 0x0134 0x0
apb_write 0x0018 1
apb_write 0x000c 1
apb_write 0x2000 1
apb_write 0x2030 1
collect 1 1
push 1 0x20000
wait_compl 1 1 10400
apb_read  0x2038 1
end
