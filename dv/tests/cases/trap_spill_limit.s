# one spill block allowed: depth 12 is reached, the thirteenth push traps
.org 0x100
start:
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    SSY done
    NOP
done:
    EXIT
.launch warp=6 entry=start regs=4 stack_base=0x20000000 stack_limit=0x2000003f
.expect_trap warp=6 cause=8 pc=start+96
