# Completion and interrupt flow of client 3: IRQ_STATUS, IRQ_ENABLE, the
# level irq line, write-one-to-clear, the completion queue and the collector.
# Each empty frame gets 10,400 cycles, the frame bound of the specification.
seed 13
axi_latency 0 3
axi_stall 10

apb_write 0x0168 0x40000
apb_write 0x0170 0x4ffff
apb_write 0x0018 3
apb_write 0x000c 1
apb_write 0x4000 1
collect 3 0

# EMPTY DESCRIPTORS, TAGS 0xD0 TO 0xD5
mem 0x40000 0x000000d04f560001
mem 0x40008 0x0000000000041000
mem 0x40018 0x0000000000042000
mem 0x40020 0x3f8000003dcccccd
mem 0x40040 0x000000d14f560001
mem 0x40048 0x0000000000041000
mem 0x40058 0x0000000000042000
mem 0x40060 0x3f8000003dcccccd
mem 0x40080 0x000000d24f560001
mem 0x40088 0x0000000000041000
mem 0x40098 0x0000000000042000
mem 0x400a0 0x3f8000003dcccccd
mem 0x400c0 0x000000d34f560001
mem 0x400c8 0x0000000000041000
mem 0x400d8 0x0000000000042000
mem 0x400e0 0x3f8000003dcccccd
mem 0x40100 0x000000d44f560001
mem 0x40108 0x0000000000041000
mem 0x40118 0x0000000000042000
mem 0x40120 0x3f8000003dcccccd
mem 0x40140 0x000000d54f560001
mem 0x40148 0x0000000000041000
mem 0x40158 0x0000000000042000
mem 0x40160 0x3f8000003dcccccd

# STATUS SET, LINE LOW WHILE IRQ_ENABLE IS 0
expect_irq 3 0
push 3 0x40000
wait 10400
apb_read  0x402c 1
apb_read  0x4004 0x1100 0x1773
expect_irq 3 0

# LEVEL OUTPUT FOLLOWS THE ENABLE
apb_write 0x4030 1
wait 2
expect_irq 3 1
apb_write 0x4030 0
wait 2
expect_irq 3 0
apb_write 0x4030 1
wait 2
expect_irq 3 1
expect_irq 0 0
expect_irq 1 0
expect_irq 2 0

# ONLY A ONE IN BIT 0 CLEARS
apb_write 0x402c 0
apb_write 0x402c 0xfffffffe
wait 2
apb_read  0x402c 1
expect_irq 3 1
apb_write 0x402c 1
wait 2
expect_irq 3 0
apb_read  0x402c 0
apb_read  0x4004 0x0100 0x1773

# THE ENTRY STAYS UNTIL POPPED
apb_read  0x4010 0xd0
apb_read  0x4014 0x80000000
apb_read  0x4018 0
apb_read  0x401c 0
apb_read  0x4020 0
apb_read  0x4010 0xd0
apb_write 0x4028 1
apb_read  0x4004 0x0000 0x1773
apb_read  0x4010 0
apb_read  0x4014 0
apb_read  0x4018 0
apb_read  0x401c 0
apb_read  0x4020 0
apb_read  0x4024 0

# A POP OF AN EMPTY QUEUE DOES NOTHING
apb_write 0x4028 1
apb_read  0x4004 0x0000 0x1773
apb_read  0x4038 1

# TWO COMPLETIONS, ONE CLEAR, POSTED IN PUSH ORDER
push 3 0x40040
push 3 0x40080
wait 20800
expect_irq 3 1
apb_read  0x4004 0x1200 0x1773
apb_write 0x402c 1
wait 2
expect_irq 3 0
apb_read  0x4004 0x0200 0x1773
apb_read  0x4010 0xd1
apb_write 0x4028 1
apb_read  0x4004 0x0100 0x1773
apb_read  0x4010 0xd2
apb_write 0x4028 1
apb_read  0x4004 0x0000 0x1773
expect_irq 3 0

# A NEW COMPLETION SETS THE STATUS AGAIN
push 3 0x400c0
wait 10400
expect_irq 3 1
apb_read  0x4010 0xd3
apb_write 0x4028 1
apb_write 0x402c 1
wait 2
expect_irq 3 0

# COLLECTOR
collect 3 1
push 3 0x40100
push 3 0x40140
push 3 0x40000
wait_compl 3 3 40000
wait 20
apb_read  0x4004 0x0000 0x1773
expect_irq 3 0
apb_read  0x4038 7
apb_read  0x403c 0
end
