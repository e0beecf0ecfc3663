# every warp loads from outside its window and then streams seven SFU instructions that do
# not depend on the load. At half rate the SFU is busy for eight cycles after each half, so
# when the poisoned result arrives a younger SFU instruction of the warp has often sent its
# low half and not its high half, and the high half must still be sent. Each slot is then
# launched again, as soon as its exit record is taken, with a program that uses the same
# pending-write entries, so a late result of the trapped warp would land in the new one.
# The launches take turns, so only a few warps share the SFU at a time.
.org 0x100
start:
    S2R r1, laneid
    I2F r1, r1
    LI r0, 0x30000000
bad_load:
    LD r2, [r0 + 0]
    SIN r3, r1
    COS r4, r1
    EX2 r5, r1
    SIN r6, r1
    COS r7, r1
    EX2 r8, r1
    SIN r9, r1
    EXIT
clean:
    S2R r1, laneid
    I2F r1, r1
    SIN r3, r1
    COS r4, r1
    EX2 r5, r1
    SIN r6, r1
    FADD r10, r3, r4
    FMUL r11, r5, r6
    FADD r12, r10, r11
    F2I r13, r12
    EXIT
.launch warp=0 cta=256 barrier=0 cta_warps=1 entry=start regs=16
.launch warp=0 cta=257 barrier=0 cta_warps=1 entry=clean regs=16
.launch warp=1 cta=258 barrier=1 cta_warps=1 entry=start regs=16
.launch warp=1 cta=259 barrier=1 cta_warps=1 entry=clean regs=16
.launch warp=2 cta=260 barrier=2 cta_warps=1 entry=start regs=16
.launch warp=2 cta=261 barrier=2 cta_warps=1 entry=clean regs=16
.launch warp=3 cta=262 barrier=3 cta_warps=1 entry=start regs=16
.launch warp=3 cta=263 barrier=3 cta_warps=1 entry=clean regs=16
.launch warp=4 cta=264 barrier=4 cta_warps=1 entry=start regs=16
.launch warp=4 cta=265 barrier=4 cta_warps=1 entry=clean regs=16
.launch warp=5 cta=266 barrier=5 cta_warps=1 entry=start regs=16
.launch warp=5 cta=267 barrier=5 cta_warps=1 entry=clean regs=16
.launch warp=6 cta=268 barrier=6 cta_warps=1 entry=start regs=16
.launch warp=6 cta=269 barrier=6 cta_warps=1 entry=clean regs=16
.launch warp=7 cta=270 barrier=7 cta_warps=1 entry=start regs=16
.launch warp=7 cta=271 barrier=7 cta_warps=1 entry=clean regs=16
.launch warp=8 cta=272 barrier=8 cta_warps=1 entry=start regs=16
.launch warp=8 cta=273 barrier=8 cta_warps=1 entry=clean regs=16
.launch warp=9 cta=274 barrier=9 cta_warps=1 entry=start regs=16
.launch warp=9 cta=275 barrier=9 cta_warps=1 entry=clean regs=16
.launch warp=10 cta=276 barrier=10 cta_warps=1 entry=start regs=16
.launch warp=10 cta=277 barrier=10 cta_warps=1 entry=clean regs=16
.launch warp=11 cta=278 barrier=11 cta_warps=1 entry=start regs=16
.launch warp=11 cta=279 barrier=11 cta_warps=1 entry=clean regs=16
.launch warp=12 cta=280 barrier=12 cta_warps=1 entry=start regs=16
.launch warp=12 cta=281 barrier=12 cta_warps=1 entry=clean regs=16
.launch warp=13 cta=282 barrier=13 cta_warps=1 entry=start regs=16
.launch warp=13 cta=283 barrier=13 cta_warps=1 entry=clean regs=16
.launch warp=14 cta=284 barrier=14 cta_warps=1 entry=start regs=16
.launch warp=14 cta=285 barrier=14 cta_warps=1 entry=clean regs=16
.launch warp=15 cta=286 barrier=15 cta_warps=1 entry=start regs=16
.launch warp=15 cta=287 barrier=15 cta_warps=1 entry=clean regs=16
.launch warp=16 cta=288 barrier=0 cta_warps=1 entry=start regs=16
.launch warp=16 cta=289 barrier=0 cta_warps=1 entry=clean regs=16
.launch warp=17 cta=290 barrier=1 cta_warps=1 entry=start regs=16
.launch warp=17 cta=291 barrier=1 cta_warps=1 entry=clean regs=16
.launch warp=18 cta=292 barrier=2 cta_warps=1 entry=start regs=16
.launch warp=18 cta=293 barrier=2 cta_warps=1 entry=clean regs=16
.launch warp=19 cta=294 barrier=3 cta_warps=1 entry=start regs=16
.launch warp=19 cta=295 barrier=3 cta_warps=1 entry=clean regs=16
.launch warp=20 cta=296 barrier=4 cta_warps=1 entry=start regs=16
.launch warp=20 cta=297 barrier=4 cta_warps=1 entry=clean regs=16
.launch warp=21 cta=298 barrier=5 cta_warps=1 entry=start regs=16
.launch warp=21 cta=299 barrier=5 cta_warps=1 entry=clean regs=16
.launch warp=22 cta=300 barrier=6 cta_warps=1 entry=start regs=16
.launch warp=22 cta=301 barrier=6 cta_warps=1 entry=clean regs=16
.launch warp=23 cta=302 barrier=7 cta_warps=1 entry=start regs=16
.launch warp=23 cta=303 barrier=7 cta_warps=1 entry=clean regs=16
.launch warp=24 cta=304 barrier=8 cta_warps=1 entry=start regs=16
.launch warp=24 cta=305 barrier=8 cta_warps=1 entry=clean regs=16
.launch warp=25 cta=306 barrier=9 cta_warps=1 entry=start regs=16
.launch warp=25 cta=307 barrier=9 cta_warps=1 entry=clean regs=16
.launch warp=26 cta=308 barrier=10 cta_warps=1 entry=start regs=16
.launch warp=26 cta=309 barrier=10 cta_warps=1 entry=clean regs=16
.launch warp=27 cta=310 barrier=11 cta_warps=1 entry=start regs=16
.launch warp=27 cta=311 barrier=11 cta_warps=1 entry=clean regs=16
.launch warp=28 cta=312 barrier=12 cta_warps=1 entry=start regs=16
.launch warp=28 cta=313 barrier=12 cta_warps=1 entry=clean regs=16
.launch warp=29 cta=314 barrier=13 cta_warps=1 entry=start regs=16
.launch warp=29 cta=315 barrier=13 cta_warps=1 entry=clean regs=16
.launch warp=30 cta=316 barrier=14 cta_warps=1 entry=start regs=16
.launch warp=30 cta=317 barrier=14 cta_warps=1 entry=clean regs=16
.launch warp=31 cta=318 barrier=15 cta_warps=1 entry=start regs=16
.launch warp=31 cta=319 barrier=15 cta_warps=1 entry=clean regs=16
.launch warp=32 cta=320 barrier=0 cta_warps=1 entry=start regs=16
.launch warp=32 cta=321 barrier=0 cta_warps=1 entry=clean regs=16
.launch warp=33 cta=322 barrier=1 cta_warps=1 entry=start regs=16
.launch warp=33 cta=323 barrier=1 cta_warps=1 entry=clean regs=16
.launch warp=34 cta=324 barrier=2 cta_warps=1 entry=start regs=16
.launch warp=34 cta=325 barrier=2 cta_warps=1 entry=clean regs=16
.launch warp=35 cta=326 barrier=3 cta_warps=1 entry=start regs=16
.launch warp=35 cta=327 barrier=3 cta_warps=1 entry=clean regs=16
.launch warp=36 cta=328 barrier=4 cta_warps=1 entry=start regs=16
.launch warp=36 cta=329 barrier=4 cta_warps=1 entry=clean regs=16
.launch warp=37 cta=330 barrier=5 cta_warps=1 entry=start regs=16
.launch warp=37 cta=331 barrier=5 cta_warps=1 entry=clean regs=16
.launch warp=38 cta=332 barrier=6 cta_warps=1 entry=start regs=16
.launch warp=38 cta=333 barrier=6 cta_warps=1 entry=clean regs=16
.launch warp=39 cta=334 barrier=7 cta_warps=1 entry=start regs=16
.launch warp=39 cta=335 barrier=7 cta_warps=1 entry=clean regs=16
.launch warp=40 cta=336 barrier=8 cta_warps=1 entry=start regs=16
.launch warp=40 cta=337 barrier=8 cta_warps=1 entry=clean regs=16
.launch warp=41 cta=338 barrier=9 cta_warps=1 entry=start regs=16
.launch warp=41 cta=339 barrier=9 cta_warps=1 entry=clean regs=16
.launch warp=42 cta=340 barrier=10 cta_warps=1 entry=start regs=16
.launch warp=42 cta=341 barrier=10 cta_warps=1 entry=clean regs=16
.launch warp=43 cta=342 barrier=11 cta_warps=1 entry=start regs=16
.launch warp=43 cta=343 barrier=11 cta_warps=1 entry=clean regs=16
.launch warp=44 cta=344 barrier=12 cta_warps=1 entry=start regs=16
.launch warp=44 cta=345 barrier=12 cta_warps=1 entry=clean regs=16
.launch warp=45 cta=346 barrier=13 cta_warps=1 entry=start regs=16
.launch warp=45 cta=347 barrier=13 cta_warps=1 entry=clean regs=16
.launch warp=46 cta=348 barrier=14 cta_warps=1 entry=start regs=16
.launch warp=46 cta=349 barrier=14 cta_warps=1 entry=clean regs=16
.launch warp=47 cta=350 barrier=15 cta_warps=1 entry=start regs=16
.launch warp=47 cta=351 barrier=15 cta_warps=1 entry=clean regs=16
.expect_trap warp=0 cause=11 pc=bad_load
.expect_trap warp=1 cause=11 pc=bad_load
.expect_trap warp=2 cause=11 pc=bad_load
.expect_trap warp=3 cause=11 pc=bad_load
.expect_trap warp=4 cause=11 pc=bad_load
.expect_trap warp=5 cause=11 pc=bad_load
.expect_trap warp=6 cause=11 pc=bad_load
.expect_trap warp=7 cause=11 pc=bad_load
.expect_trap warp=8 cause=11 pc=bad_load
.expect_trap warp=9 cause=11 pc=bad_load
.expect_trap warp=10 cause=11 pc=bad_load
.expect_trap warp=11 cause=11 pc=bad_load
.expect_trap warp=12 cause=11 pc=bad_load
.expect_trap warp=13 cause=11 pc=bad_load
.expect_trap warp=14 cause=11 pc=bad_load
.expect_trap warp=15 cause=11 pc=bad_load
.expect_trap warp=16 cause=11 pc=bad_load
.expect_trap warp=17 cause=11 pc=bad_load
.expect_trap warp=18 cause=11 pc=bad_load
.expect_trap warp=19 cause=11 pc=bad_load
.expect_trap warp=20 cause=11 pc=bad_load
.expect_trap warp=21 cause=11 pc=bad_load
.expect_trap warp=22 cause=11 pc=bad_load
.expect_trap warp=23 cause=11 pc=bad_load
.expect_trap warp=24 cause=11 pc=bad_load
.expect_trap warp=25 cause=11 pc=bad_load
.expect_trap warp=26 cause=11 pc=bad_load
.expect_trap warp=27 cause=11 pc=bad_load
.expect_trap warp=28 cause=11 pc=bad_load
.expect_trap warp=29 cause=11 pc=bad_load
.expect_trap warp=30 cause=11 pc=bad_load
.expect_trap warp=31 cause=11 pc=bad_load
.expect_trap warp=32 cause=11 pc=bad_load
.expect_trap warp=33 cause=11 pc=bad_load
.expect_trap warp=34 cause=11 pc=bad_load
.expect_trap warp=35 cause=11 pc=bad_load
.expect_trap warp=36 cause=11 pc=bad_load
.expect_trap warp=37 cause=11 pc=bad_load
.expect_trap warp=38 cause=11 pc=bad_load
.expect_trap warp=39 cause=11 pc=bad_load
.expect_trap warp=40 cause=11 pc=bad_load
.expect_trap warp=41 cause=11 pc=bad_load
.expect_trap warp=42 cause=11 pc=bad_load
.expect_trap warp=43 cause=11 pc=bad_load
.expect_trap warp=44 cause=11 pc=bad_load
.expect_trap warp=45 cause=11 pc=bad_load
.expect_trap warp=46 cause=11 pc=bad_load
.expect_trap warp=47 cause=11 pc=bad_load
