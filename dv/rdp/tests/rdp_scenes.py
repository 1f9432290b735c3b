import copy
import json
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))
import rdp_model as rm  # noqa: E402

# BUILDS
BUILDS = {
    "default": dict(max_n=512, max_c=256, desc_depth=4, compl_depth=4),
    "small": dict(max_n=256, max_c=64, desc_depth=4, compl_depth=4),
    "large": dict(max_n=1024, max_c=256, desc_depth=4, compl_depth=4),
}

# REGISTERS
REG = dict(ID=0x000, CONFIG=0x004, CTRL=0x008, STATUS=0x00C, WIN_BASE_LO=0x010,
           WIN_BASE_HI=0x014, WIN_LIMIT_LO=0x018, WIN_LIMIT_HI=0x01C, DESC_LO=0x020,
           DESC_HI=0x024, IRQ_STATUS=0x028, IRQ_ENABLE=0x02C, FRAMES=0x030, REFUSED=0x034,
           COMPL=0x040, COMPL_POP=0x05C, COEF_ADDR=0x060, COEF_DATA=0x064)
ID_VALUE = 0x4F565201

# TRAFFIC AND LIMITS
LATENCY = (20, 60)
STALL = 20
WINDOW_BASE = 0x12_0000_0000
WINDOW_BYTES = 1 << 26
LIMIT_LATENCY = 4000        # L in the watchdog limits, far above anything the traffic gives
GUARD_BYTES = 64
ALL_STEPS = (1 << 10) - 1


def bound(d, latency):
    """Completion bound B of a descriptor dict."""
    n, nc, a, r, c = d["n"], d["nc"], d["channels"], d["r_bins"], d["c"]
    rng, dop, cf = bool(d["range_pass"]), bool(d["doppler_pass"]), bool(d["cfar"])
    return (10_000 + 2 * n * nc * a * rng + 2 * r * c * a * dop + 3 * r * c * cf
            + latency * (a * nc / 8 + a * r / 8 + 32))


def phase_of(buffer, write):
    """Phase of a burst to a buffer."""
    if buffer == "desc":
        return rm.PHASE_FETCH
    if buffer == "adc" or (buffer == "range_cube" and write):
        return rm.PHASE_RANGE
    return rm.PHASE_DOPPLER


# SCENE
class Scene:
    def __init__(self, name, build, seed, window=None):
        self.name = name
        self.build = build
        self.cfg = BUILDS[build]
        self.rng = np.random.default_rng(seed)
        self.seed = seed
        self.mem = rm.Memory()
        self.cmds = []
        self.frames = []
        self.window = window or (WINDOW_BASE, WINDOW_BASE + WINDOW_BYTES - 1)
        self.next_addr = self.window[0] + 0x1000
        self.range_table = np.zeros(rm.MAX_FFT, dtype=np.int64)
        self.doppler_table = np.zeros(rm.MAX_FFT, dtype=np.int64)
        self.limit = 50_000
        self.burst_log = True
        self.bounded = True   # the traffic keeps to the completion bound's assumptions
        self.dont_care = []

    # commands
    def cmd(self, text):
        self.cmds.append(text)

    def write(self, reg, value, err=0):
        addr = REG[reg] if isinstance(reg, str) else reg
        self.cmd(f"apb_write 0x{addr:03x} 0x{value & 0xFFFFFFFF:x}" + (" 1" if err else ""))

    def read(self, reg, value, mask=0xFFFFFFFF, err=0):
        addr = REG[reg] if isinstance(reg, str) else reg
        self.cmd(f"apb_read 0x{addr:03x} 0x{value:x} 0x{mask:x}" + (" 1" if err else ""))

    def setup(self, latency=LATENCY, stall=STALL, tables="random"):
        self.cmd(f"seed {self.seed}")
        self.cmd(f"axi_latency {latency[0]} {latency[1]}")
        self.cmd(f"axi_stall {stall}")
        self.cmd(f"burst_log {int(self.burst_log)}")
        self.cmd("mem_file {image}")
        self.set_window(*self.window)
        self.write("IRQ_ENABLE", 3)
        self.load_tables(tables)

    def hold_writes(self, permille, low, high):
        """Long runs of WREADY low, which the completion bound does not cover."""
        self.cmd(f"w_hold {permille} {low} {high}")
        self.bounded = self.bounded and permille == 0

    def set_window(self, base, limit):
        self.window = (base, limit)
        self.write("WIN_BASE_LO", base & 0xFFFFFFFF)
        self.write("WIN_BASE_HI", base >> 32)
        self.write("WIN_LIMIT_LO", limit & 0xFFFFFFFF)
        self.write("WIN_LIMIT_HI", limit >> 32)

    def load_tables(self, kind="random"):
        for table, size, store in ((0, self.cfg["max_n"], self.range_table),
                                   (1, self.cfg["max_c"], self.doppler_table)):
            if kind == "hann":
                k = np.arange(size)
                values = np.round(32768 * (0.54 - 0.46 * np.cos(2 * np.pi * k / size)))
            elif kind == "unit":
                values = np.full(size, 0x8000)
            else:
                values = self.rng.integers(0x4000, 0x10000, size)
                values[:4] = (0xFFFF, 0x8000, 0x0000, 0x7FFF)
            store[:size] = values.astype(np.int64)
            self.write("COEF_ADDR", table << 16)
            for value in store[:size]:
                self.write("COEF_DATA", int(value))
            # read back a few, the index steps on every read
            for index in sorted(self.rng.choice(size, 4, replace=False)):
                self.write("COEF_ADDR", table << 16 | int(index))
                self.read("COEF_DATA", int(store[index]), 0xFFFF)
                self.read("COEF_ADDR", table << 16 | (int(index) + 1) % 1024, 0x103FF)

    # memory
    def alloc(self, length, align=8, cross=True):
        """An address for a buffer, placed off any 4 KB boundary when cross is set."""
        addr = (self.next_addr + align - 1) // align * align
        if cross:
            addr += 8 * int(self.rng.integers(0, 512)) // align * align
        self.next_addr = addr + length + GUARD_BYTES
        self.fill(addr - GUARD_BYTES, length + 2 * GUARD_BYTES)
        return addr

    def fill(self, addr, length):
        """Random bytes where the engine must not write, or will overwrite."""
        words = self.rng.integers(0, 1 << 63, (length + 7) // 8, dtype=np.int64)
        self.mem.write(addr & ~7, words.astype(np.uint64))

    def adc(self, ns, nc, a, level=20000, layout="planar"):
        """ADC buffer of random samples; returns (addr, chirp_stride, chan_stride)."""
        beat_bytes = 8 * ((ns + 1) // 2)
        pad = 8 * int(self.rng.integers(0, 3))
        if layout == "interleaved":
            chan_stride = beat_bytes + pad
            chirp_stride = a * chan_stride
        else:
            chirp_stride = beat_bytes + pad
            chan_stride = nc * chirp_stride + 8 * int(self.rng.integers(0, 3))
        length = (nc - 1) * chirp_stride + (a - 1) * chan_stride + beat_bytes
        addr = self.alloc(length)
        for channel in range(a):
            for chirp in range(nc):
                re = self.rng.integers(-level, level + 1, ns)
                im = self.rng.integers(-level, level + 1, ns)
                self.mem.write_samples(addr + chirp * chirp_stride + channel * chan_stride, re, im)
        return addr, chirp_stride, chan_stride

    # frames
    def fields(self, n, ns, c, nc, a, r, passes="rd", cube=True, pmap=True, cfar=True, level=20000,
               layout="planar", **extra):
        d = dict(n=n, ns=ns, c=c, nc=nc, channels=a, r_bins=r,
                 range_pass=int("r" in passes), doppler_pass=int("d" in passes),
                 write_doppler_cube=int(cube), write_power_map=int(pmap), cfar=int(cfar),
                 range_scale=ALL_STEPS, doppler_scale=0xFF,
                 power_shift=int(self.rng.integers(8, 16)),
                 tag=int(self.rng.integers(1, 1 << 32)))
        if cfar:
            d.update(self.cfar_fields(c, r))
        d.update(extra)
        if d["range_pass"]:
            d["adc_addr"], d["chirp_stride"], d["chan_stride"] = self.adc(ns, nc, a, level, layout)
        d.setdefault("range_cube_addr", self.alloc(4 * n * c * a))
        if not d["range_pass"]:
            self.range_cube(d, level)
        if d["doppler_pass"] and cube:
            d.setdefault("doppler_cube_addr", self.alloc(4 * c * a * r))
        if d["doppler_pass"] and pmap:
            d.setdefault("power_map_addr", self.alloc(4 * c * r))
        if cfar and d.get("capacity", 0):
            d.setdefault("det_list_addr", self.alloc(16 * d["capacity"]))
        return d

    def cfar_fields(self, c, r):
        guard = int(self.rng.integers(0, 3))
        train = int(self.rng.choice([t for t in (1, 2, 4, 8) if 2 * (guard + t) + 1 <= c]))
        rguard = int(self.rng.integers(0, 2))
        rtrain = int(self.rng.choice([t for t in (1, 2) if 2 * (rguard + t) + 1 <= r]))
        return dict(doppler_test=1, range_test=1, peak_test=1,
                    doppler_mode=int(self.rng.integers(0, 3)), range_mode=int(self.rng.integers(0, 3)),
                    doppler_guard=guard, doppler_train=train, range_guard=rguard, range_train=rtrain,
                    doppler_alpha=int(self.rng.integers(0x100, 0x600)),
                    range_alpha=int(self.rng.integers(0x100, 0x600)),
                    min_range=0, max_range=r - 1, capacity=int(self.rng.integers(8, 64)))

    def range_cube(self, d, level):
        """A range cube left in memory for a Doppler-only frame."""
        n, c, a = d["n"], d["c"], d["channels"]
        re = self.rng.integers(-level, level + 1, n * c * a)
        im = self.rng.integers(-level, level + 1, n * c * a)
        self.mem.write_samples(d["range_cube_addr"], re, im)

    def descriptor(self, d, addr=None, reserved=0):
        if addr is None:
            addr = self.alloc(64, align=64, cross=False)
        self.mem.write(addr, rm.encode_desc(d, reserved))
        return addr

    def push(self, d, expect="model", err=0, addr=None, reserved=0, command=None, **info):
        """Write a descriptor and push it; expect is model, bus_error or aborted.

        command replaces the plain push, for commands that push the address themselves.
        """
        if addr is None:
            addr = self.descriptor(d, reserved=reserved)
        self.cmd(command.format(addr=addr) if command else f"push 0x{addr:x}" + (" 1" if err else ""))
        if not err:
            self.frames.append(dict(addr=addr, expect=expect, window=tuple(self.window),
                                    tables=(self.range_table.copy(), self.doppler_table.copy()),
                                    **info))
            self.limit += int(bound(rm.decode_desc(self.mem.read_bytes(addr, 64)), LIMIT_LATENCY))
        return addr

    def finish(self, frames=None):
        count = len(self.frames) if frames is None else frames
        self.cmd(f"wait_compl {count} {self.limit}")
        self.cmd(f"wait_idle {self.limit}")
        self.cmd("dump {dump}")
        self.cmd("end")

    # files
    def write_files(self, out):
        out = out.resolve()
        out.mkdir(parents=True, exist_ok=True)
        image = out / f"{self.name}.hex"
        with open(image, "w") as fh:
            for page in sorted(self.mem.pages):
                words = self.mem.pages[page].view("<u8")
                fh.write(f"@{page * rm.Memory.PAGE // 8:x}\n")
                fh.write("\n".join(f"{int(w):016x}" for w in words))
                fh.write("\n")
        names = dict(image=image, dump=out / f"{self.name}.dump")
        (out / f"{self.name}.cmd").write_text("\n".join(c.format(**names) for c in self.cmds) + "\n")
        frames = [{key: value for key, value in frame.items() if key != "tables"} for frame in self.frames]
        meta = dict(name=self.name, build=self.build, frames=frames, limit=self.limit)
        (out / f"{self.name}.json").write_text(json.dumps(meta, indent=1))
        return out / f"{self.name}.cmd"


def expectations(scene):
    """Model results of every frame, in push order, and the memory after them.

    Frames that end by a bus error or an abort run on a copy so that their
    counts bound what the engine may have reached, and their output buffers
    become don't-care regions.
    """
    mem = copy.deepcopy(scene.mem)
    results = []
    dont_care = list(scene.dont_care)
    for frame in scene.frames:
        args = (frame["addr"], frame["window"], *frame["tables"], scene.cfg["max_n"], scene.cfg["max_c"])
        if frame["expect"] == "model":
            res = rm.run_frame(mem, *args)
        else:
            res = rm.run_frame(copy.deepcopy(mem), *args)
            d = res["desc"]
            if d is not None:
                for buffer, first, length in rm.buffer_extents(d):
                    if buffer != rm.BUFFER_ADC and (buffer != rm.BUFFER_RANGE_CUBE or d["range_pass"]):
                        dont_care.append((first, length))
        results.append(res)
    return results, mem, dont_care


# SCENES OF THE PASSES
def frame_scene(name, build, seed, specs, **setup):
    scene = Scene(name, build, seed)
    scene.setup(**setup)
    for spec in specs:
        scene.push(scene.fields(**spec))
    scene.finish()
    return scene


def scene_range_only(build, seed):
    return frame_scene("range_only", build, seed, [
        dict(n=32, ns=29, c=16, nc=9, a=2, r=8, passes="r", cfar=False),
        dict(n=16, ns=16, c=16, nc=16, a=1, r=0, passes="r", cfar=False, cube=False, pmap=False)])


def scene_doppler_only(build, seed):
    return frame_scene("doppler_only", build, seed, [
        dict(n=32, ns=32, c=16, nc=13, a=2, r=24, passes="d"),
        dict(n=16, ns=16, c=32, nc=32, a=1, r=16, passes="d", cube=False)])


def scene_both(build, seed):
    return frame_scene("both", build, seed, [
        dict(n=32, ns=27, c=16, nc=11, a=3, r=16),
        dict(n=64, ns=64, c=32, nc=20, a=2, r=40, layout="interleaved"),
        dict(n=16, ns=16, c=16, nc=16, a=4, r=16, pmap=False),
        dict(n=16, ns=9, c=16, nc=5, a=1, r=8, cube=False, cfar=False)])


def scene_channels(build, seed):
    return frame_scene("channels", build, seed, [
        dict(n=64, ns=50, c=32, nc=30, a=1, r=32),
        dict(n=16, ns=16, c=16, nc=2, a=256, r=8, capacity=200)])


def scene_largest(build, seed):
    cfg = BUILDS[build]
    n, c = cfg["max_n"], cfg["max_c"]
    return frame_scene("largest", build, seed, [
        dict(n=n, ns=n - 3, c=16, nc=3, a=1, r=16),
        dict(n=16, ns=16, c=c, nc=c - 5, a=1, r=8),
        dict(n=n, ns=n, c=c, nc=2, a=1, r=8, cfar=False)])


def scene_saturate(build, seed):
    """Full-scale samples, unscaled FFT steps and no power shift."""
    scene = Scene("saturate", build, seed)
    scene.setup()
    for n, c, a in ((32, 16, 4), (16, 32, 3)):
        d = scene.fields(n=n, ns=n, c=c, nc=c, a=a, r=16, level=32767,
                         range_scale=int(scene.rng.integers(0, 1 << 10)),
                         doppler_scale=int(scene.rng.integers(0, 1 << 8)), power_shift=0)
        scene.push(d)
    scene.push(scene.fields(n=16, ns=16, c=16, nc=16, a=2, r=16), reserved=(1 << 64) - 1)
    scene.finish()
    return scene


def scene_rd1(build, seed):
    """C = 16, A = 2, cube and map written, long runs of WREADY low."""
    scene = Scene("rd1", build, seed)
    scene.setup()
    scene.hold_writes(4, 100, 1500)
    scene.push(scene.fields(n=32, ns=32, c=16, nc=16, a=2, r=32))
    scene.push(scene.fields(n=16, ns=16, c=16, nc=12, a=2, r=16, passes="d"))
    scene.finish()
    return scene


# REGISTER SCENE
def scene_registers(build, seed):
    cfg = BUILDS[build]
    scene = Scene("registers", build, seed)
    config = ((cfg["max_n"].bit_length() - 1) | (cfg["max_c"].bit_length() - 1) << 4
              | cfg["desc_depth"] << 8 | cfg["compl_depth"] << 12)

    # reset values
    scene.read("ID", ID_VALUE)
    scene.read("CONFIG", config, 0xFFFF)
    for reg in ("CTRL", "STATUS", "WIN_BASE_LO", "WIN_BASE_HI", "WIN_LIMIT_LO", "WIN_LIMIT_HI",
                "DESC_LO", "DESC_HI", "IRQ_STATUS", "IRQ_ENABLE", "FRAMES", "REFUSED", "COEF_ADDR"):
        scene.read(reg, 0)
    for word in range(7):
        scene.read(REG["COMPL"] + 4 * word, 0)

    # unmapped offsets and read-only registers
    for offset in (0x038, 0x03C, 0x068, 0x06C, 0x100, 0x800, 0xFFC):
        scene.read(offset, 0, err=1)
        scene.write(offset, 0xFFFFFFFF, err=1)
    for reg in ("ID", "CONFIG", "STATUS", "FRAMES", "REFUSED"):
        scene.write(reg, 0xFFFFFFFF, err=1)
    for word in range(7):
        scene.write(REG["COMPL"] + 4 * word, 0xFFFFFFFF, err=1)
    scene.read("ID", ID_VALUE)
    scene.read("STATUS", 0)

    # read and write registers
    for reg, mask in (("WIN_BASE_HI", 0xFF), ("WIN_LIMIT_HI", 0xFF), ("IRQ_ENABLE", 0x3),
                      ("COEF_ADDR", 0x103FF)):
        scene.write(reg, 0xFFFFFFFF)
        scene.read(reg, mask, mask)
        scene.write(reg, 0)
        scene.read(reg, 0, mask)
    for reg in ("WIN_BASE_LO", "WIN_LIMIT_LO", "DESC_LO"):
        scene.write(reg, 0xA5A5_5A5A)
        scene.read(reg, 0xA5A5_5A5A)
    scene.write("COMPL_POP", 1, err=1)

    # strobes and protection are ignored
    scene.cmd("apb_write_strb 0x010 0x12345678 0 0")
    scene.read("WIN_BASE_LO", 0x12345678)
    scene.cmd("apb_write_strb 0x020 0x9abcdef0 1 6")
    scene.read("DESC_LO", 0x9ABCDEF0)

    # coefficients: index steps, wraps in 1024 and ignores entries past the table
    scene.window = (WINDOW_BASE, WINDOW_BASE + WINDOW_BYTES - 1)
    scene.setup(tables="random")
    size = cfg["max_c"]
    scene.write("COEF_ADDR", 1 << 16 | 1023)
    scene.write("COEF_DATA", 0x1234)
    scene.read("COEF_ADDR", 1 << 16, 0x103FF)
    scene.read("COEF_DATA", int(scene.doppler_table[0]), 0xFFFF)
    scene.write("COEF_ADDR", 1 << 16 | size)
    scene.read("COEF_DATA", 0, 0xFFFF)
    scene.read("COEF_ADDR", 1 << 16 | (size + 1), 0x103FF)

    # a misaligned push
    scene.cmd(f"push 0x{WINDOW_BASE + 0x20:x} 1")
    scene.read("REFUSED", 1)

    # reservations: queued, running and waiting together stay below the depth
    scene.write("IRQ_ENABLE", 0)
    scene.cmd("collect 0")
    long_frame = scene.fields(n=64, ns=64, c=32, nc=32, a=2, r=32)
    scene.push(long_frame)
    bad = dict(n=16, c=16, nc=1, channels=1, tag=0x5A5A0000)
    for k in range(cfg["compl_depth"] - 1):
        scene.push(dict(bad, tag=0x5A5A0000 + k))
    scene.push(dict(bad, tag=0x5A5A00FF), err=1)
    scene.read("REFUSED", 2)
    scene.cmd(f"wait_idle {scene.limit}")
    scene.read("STATUS", cfg["compl_depth"] << 12, 0xFF0F)
    scene.read("FRAMES", cfg["compl_depth"])
    scene.cmd("expect_irq 0")
    scene.read("IRQ_STATUS", 3, 3)
    scene.read("COMPL", rm.STATUS_OK, 0xF)
    scene.push(dict(bad, tag=0x5A5A00FE), err=1)
    scene.read("REFUSED", 3)

    # interrupt enables and W1C
    scene.write("IRQ_ENABLE", 1)
    scene.cmd("expect_irq 1")
    scene.write("IRQ_STATUS", 1)
    scene.read("IRQ_STATUS", 2, 3)
    scene.cmd("expect_irq 0")
    scene.write("IRQ_ENABLE", 2)
    scene.cmd("expect_irq 1")
    scene.write("IRQ_STATUS", 2)
    scene.cmd("expect_irq 0")
    scene.read("IRQ_STATUS", 0, 3)

    # one pop makes room for one push
    scene.cmd("pop_compl")
    scene.read("STATUS", (cfg["compl_depth"] - 1) << 12, 0xF000)
    scene.push(dict(bad, tag=0x5A5A0077))
    scene.push(dict(bad, tag=0x5A5A0078), err=1)

    # soft reset while idle, and pushes during one
    scene.cmd(f"wait_idle {scene.limit}")
    scene.cmd("soft_reset")
    scene.cmd("wait_soft_reset 200")
    scene.read("CTRL", 0, 1)
    scene.read("STATUS", cfg["compl_depth"] << 12, 0xF00F)
    scene.write("IRQ_ENABLE", 3)
    scene.cmd("collect 1")
    scene.cmd("drain")
    scene.read("STATUS", 0, 0xFF0F)
    scene.write("COMPL_POP", 1, err=1)
    scene.read("REFUSED", 4)
    scene.finish()
    return scene


def scene_busy(build, seed):
    """A running frame refuses window and coefficient accesses."""
    scene = Scene("busy", build, seed)
    scene.setup()
    scene.cmd("collect 0")
    scene.write("COEF_ADDR", 3)
    scene.push(scene.fields(n=64, ns=64, c=32, nc=32, a=2, r=32))
    scene.read("STATUS", 1, 0x1)
    scene.write("WIN_BASE_LO", 0xFFFF_FFF8, err=1)
    scene.write("WIN_LIMIT_HI", 0, err=1)
    scene.read("WIN_BASE_LO", WINDOW_BASE & 0xFFFFFFFF)
    scene.read("WIN_LIMIT_HI", (WINDOW_BASE + WINDOW_BYTES - 1) >> 32, 0xFF)
    scene.read("COEF_DATA", 0, err=1)
    scene.write("COEF_DATA", 0, err=1)
    scene.read("COEF_ADDR", 3, 0x103FF)
    scene.write("COEF_ADDR", 5, err=1)
    scene.read("COEF_DATA", 0, err=1)
    scene.read("COEF_ADDR", 3, 0x103FF)
    scene.cmd(f"wait_idle {scene.limit}")
    scene.read("COEF_DATA", int(scene.range_table[3]), 0xFFFF)
    scene.cmd("collect 1")
    scene.cmd("drain")
    scene.finish()
    return scene


# ERROR SCENES
def small_good(scene, **extra):
    spec = dict(n=16, ns=13, c=16, nc=10, a=2, r=16)
    spec.update(extra)
    return scene.fields(**spec)


def sync(scene):
    scene.cmd(f"wait_compl {len(scene.frames)} {scene.limit}")


def scene_malformed(build, seed):
    cfg = BUILDS[build]
    scene = Scene("malformed", build, seed)
    scene.setup()
    base = small_good(scene, cube=True, pmap=True)
    max_n, max_c = cfg["max_n"], cfg["max_c"]
    cases = [
        (1, dict(range_pass=0, doppler_pass=0)),
        (1, dict(doppler_pass=0)),  # cfar without the Doppler pass
        (2, dict(n=24)), (2, dict(n=8)), (2, dict(n=2 * max_n if max_n < 1024 else 1536)),
        (3, dict(ns=0)), (3, dict(ns=17)),
        (4, dict(c=8)), (4, dict(c=2 * max_c if 2 * max_c < 512 else 48)), (4, dict(c=48)),
        (5, dict(nc=0)), (5, dict(nc=17)),
        (6, dict(channels=0)), (6, dict(channels=257)),
        (7, dict(r_bins=0)), (7, dict(r_bins=12)), (7, dict(r_bins=24)),
        (8, dict(adc_addr=base["adc_addr"] + 4)), (8, dict(chirp_stride=base["chirp_stride"] + 4)),
        (8, dict(chan_stride=base["chan_stride"] + 2)), (8, dict(range_cube_addr=base["range_cube_addr"] + 4)),
        (8, dict(doppler_cube_addr=base["doppler_cube_addr"] + 4)),
        (8, dict(power_map_addr=base["power_map_addr"] + 1)),
        (8, dict(det_list_addr=base["det_list_addr"] + 4)),
        (9, dict(doppler_guard=5)), (9, dict(doppler_train=3)), (9, dict(doppler_train=31)),
        (9, dict(doppler_train=0)), (9, dict(doppler_guard=4, doppler_train=4)),
        (10, dict(range_guard=5)), (10, dict(range_train=15)), (10, dict(range_train=0)),
        (10, dict(range_guard=4, range_train=4)), (10, dict(range_train=6)),
        (11, dict(doppler_mode=3)), (11, dict(range_mode=3)),
        (12, dict(min_range=5, max_range=4)), (12, dict(max_range=16)),
        # checks of disabled parts do not apply
        (0, dict(doppler_test=0, doppler_guard=7, doppler_train=0, doppler_mode=3)),
        (0, dict(range_test=0, range_guard=7, range_train=0, range_mode=3)),
        (0, dict(write_doppler_cube=0, doppler_cube_addr=base["doppler_cube_addr"] + 4)),
        (0, dict(capacity=0, det_list_addr=base["det_list_addr"] + 4)),
    ]
    for number, change in cases:
        d = dict(base, **change)
        d["tag"] = int(scene.rng.integers(1, 1 << 32))
        if number == 11:
            d.update(range_test=int("range_mode" in change), doppler_test=int("doppler_mode" in change))
        got = rm.check(rm.decode_desc(rm.encode_desc(d)), scene.window, max_n, max_c)
        if got != ((rm.STATUS_MALFORMED, number) if number else (rm.STATUS_OK, 0)):
            raise ValueError(f"malformed case {number} {change} checks as {got}")
        scene.push(d)
        if number:
            scene.push(small_good(scene))
        sync(scene)
    scene.finish()
    return scene


def scene_window(build, seed):
    scene = Scene("window", build, seed)
    low = WINDOW_BASE + 0x10_0020
    high = low + 0x40_0000 - 1
    scene.window = (low, high)
    scene.next_addr = low + 0x1000
    scene.setup()
    keys = {1: "adc_addr", 2: "range_cube_addr", 3: "doppler_cube_addr", 4: "power_map_addr",
            5: "det_list_addr"}
    inside = scene.alloc(0x8000)
    for buffer, key in keys.items():
        base = small_good(scene, a=3)
        extent = {b: length for b, _, length in rm.buffer_extents(base)}[buffer]
        for where, expect in (("below", buffer), ("past", buffer), ("last", 0)):
            d = dict(base, tag=int(scene.rng.integers(1, 1 << 32)))
            if where == "below":
                d[key] = low - 8
            elif where == "past":
                d[key] = (high + 1 - extent + 8) // 8 * 8
            else:
                d[key] = (high + 1 - extent) // 8 * 8
                if d[key] + extent - 1 > high:
                    d[key] -= 8
                if buffer == 1:
                    scene.mem.write(d[key], scene.mem.read_bytes(base["adc_addr"], extent))
            got = rm.check(rm.decode_desc(rm.encode_desc(d)), scene.window, scene.cfg["max_n"],
                           scene.cfg["max_c"])
            if got != ((rm.STATUS_WINDOW, expect) if expect else (rm.STATUS_OK, 0)):
                raise ValueError(f"window case {buffer} {where} checks as {got}")
            scene.push(d)
            if expect:
                scene.push(small_good(scene))
            sync(scene)
    # descriptors outside the window or straddling its ends
    good = small_good(scene)
    for addr in (low - 0x20, high + 1 - 0x20, high + 0x1000 & ~63, inside & ~63):
        scene.mem.write(addr, rm.encode_desc(good))
        scene.push(good, addr=addr)
        scene.push(small_good(scene))
        sync(scene)
    scene.finish()
    return scene


def error_scene(name, build, seed, cases):
    """cases: (buffer, direction, response) with buffer desc, adc, range_cube,
    doppler_cube, power_map or det_list."""
    scene = Scene(name, build, seed)
    scene.setup()
    for buffer, direction, resp in cases:
        passes = "d" if buffer == "range_cube" and direction == "rd" else "rd"
        d = small_good(scene, passes=passes, a=2, r=16,
                       doppler_test=0, range_test=0, peak_test=0, capacity=24)
        addr = scene.descriptor(d)
        channel = int(scene.rng.integers(0, 2))
        chirp = int(scene.rng.integers(0, d["nc"]))
        if buffer == "desc":
            first, length = addr, 64
        elif buffer == "adc":
            first = d["adc_addr"] + chirp * d["chirp_stride"] + channel * d["chan_stride"]
            length = 8 * ((d["ns"] + 1) // 2)
        elif buffer == "range_cube":
            first, length = d["range_cube_addr"] + 4 * (channel * 16 + chirp) * 16, 4 * 16
        else:
            key = {"doppler_cube": "doppler_cube_addr", "power_map": "power_map_addr",
                   "det_list": "det_list_addr"}[buffer]
            length = {"doppler_cube": 4 * 16 * 2 * 16, "power_map": 4 * 16 * 16, "det_list": 16 * 24}[buffer]
            first = d[key]
        hit = first + 8 * int(scene.rng.integers(0, length // 8))
        scene.cmd(f"axi_error 0x{hit:x} 0x{hit + 7:x} {direction} {resp}")
        status = rm.STATUS_READ_ERROR if direction == "rd" else rm.STATUS_WRITE_ERROR
        scene.push(d, expect="bus_error", addr=addr, status=status,
                   resp=2 if resp == "slverr" else 3, phase=phase_of(buffer, direction == "wr"))
        scene.push(small_good(scene))
        sync(scene)
        scene.cmd("axi_error_clear")
    scene.finish()
    return scene


def scene_read_errors(build, seed):
    return error_scene("read_errors", build, seed, [
        (b, "rd", r) for b in ("desc", "adc", "range_cube") for r in ("slverr", "decerr")])


def scene_write_errors(build, seed):
    return error_scene("write_errors", build, seed, [
        (b, "wr", r) for b in ("range_cube", "doppler_cube", "power_map", "det_list")
        for r in ("slverr", "decerr")])


def scene_soft_reset(build, seed):
    scene = Scene("soft_reset", build, seed)
    scene.setup()
    for phase, hold in ((rm.PHASE_FETCH, 0), (rm.PHASE_RANGE, 0), (rm.PHASE_DOPPLER, 0),
                        (rm.PHASE_RANGE, 1), (rm.PHASE_DOPPLER, 1)):
        scene.hold_writes(4 * hold, 100, 1500)
        running = scene.fields(n=64, ns=64, c=32, nc=32, a=2, r=32)
        addr = scene.descriptor(running)
        queued = [small_good(scene) for _ in range(2)]
        if phase == rm.PHASE_FETCH:
            low, high = addr, addr + 63
        elif phase == rm.PHASE_RANGE:
            low = running["adc_addr"]
            high = low + 31 * running["chirp_stride"] + running["chan_stride"] + 8 * 32 - 1
        else:
            low, high = running["range_cube_addr"], running["range_cube_addr"] + 4 * 64 * 32 * 2 - 1
        scene.cmd(f"watch_burst rd 0x{low:x} 0x{high:x}")
        scene.push(running, expect="aborted", addr=addr, phase=phase, started=True)
        for d in queued:
            scene.push(d, expect="aborted", phase=rm.PHASE_FETCH, started=False)
        scene.cmd(f"wait_watch {scene.limit}")
        scene.cmd("soft_reset")
        scene.cmd(f"push 0x{scene.descriptor(small_good(scene)):x} 1")
        scene.read("CTRL", 1, 1)
        scene.cmd("wait_soft_reset 100000")
        scene.read("STATUS", 0, 0x3)
        scene.cmd("w_hold 0 1 1")
        scene.push(small_good(scene))
        sync(scene)

    # hardware reset in the range pass, then a frame on fresh settings
    d = scene.fields(n=64, ns=64, c=32, nc=32, a=2, r=32)
    scene.cmd(f"watch_burst rd 0x{d['adc_addr']:x} 0x{d['adc_addr'] + d['chan_stride']:x}")
    scene.cmd(f"push 0x{scene.descriptor(d):x}")
    scene.cmd(f"wait_watch {scene.limit}")
    scene.cmd("rst 5")
    scene.dont_care += [(first, length) for buffer, first, length in
                        rm.buffer_extents(rm.decode_desc(rm.encode_desc(d))) if buffer != rm.BUFFER_ADC]
    for reg in ("STATUS", "FRAMES", "REFUSED", "IRQ_STATUS", "IRQ_ENABLE", "WIN_BASE_LO"):
        scene.read(reg, 0)
    scene.set_window(*scene.window)
    scene.write("IRQ_ENABLE", 3)
    scene.load_tables()
    scene.push(small_good(scene))
    scene.finish()
    return scene


# CFAR SCENES
def targets_adc(scene, n, ns, c, nc, a, targets, snr_db, noise):
    """ADC samples of point targets in complex noise; targets are (range, Doppler) in bins."""
    amplitude = noise * 10 ** (snr_db / 20)
    k = np.arange(ns)[None, :]
    chirp = np.arange(nc)[:, None]
    addr = None
    beat_bytes = 8 * ((ns + 1) // 2)
    chirp_stride = beat_bytes
    chan_stride = nc * chirp_stride
    addr = scene.alloc((a - 1) * chan_stride + (nc - 1) * chirp_stride + beat_bytes)
    for channel in range(a):
        x = (scene.rng.normal(0, noise / np.sqrt(2), (nc, ns))
             + 1j * scene.rng.normal(0, noise / np.sqrt(2), (nc, ns)))
        for rng_bin, dop_bin in targets:
            phase = scene.rng.uniform(0, 2 * np.pi)
            x += amplitude * np.exp(1j * (2 * np.pi * (rng_bin * k / n + dop_bin * chirp / c) + phase))
        re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
        for row in range(nc):
            scene.mem.write_samples(addr + row * chirp_stride + channel * chan_stride, re[row], im[row])
    return addr, chirp_stride, chan_stride


def scene_cfar_targets(build, seed):
    """Point targets at 20 dB processed SNR, each to be found within one bin."""
    scene = Scene("cfar_targets", build, seed)
    scene.setup(tables="hann")
    n, c, a, r = 64, 32, 4, 48
    for frame in range(2):
        # per-sample SNR so that the coherent gain of Ns*Nc less the Hann loss gives 20 dB
        snr_db = 20 - 10 * np.log10(n * c) + 2 * 1.76 + 0.5
        targets = []
        while len(targets) < 3:
            t = (float(scene.rng.uniform(6, r - 6)), float(scene.rng.uniform(0, c)))
            if all(abs(t[0] - u[0]) > 8 or abs(t[1] - u[1]) > 6 for u in targets):
                targets.append(t)
        d = dict(n=n, ns=n, c=c, nc=c, channels=a, r_bins=r, range_pass=1, doppler_pass=1,
                 write_doppler_cube=1, write_power_map=1, cfar=1, range_scale=ALL_STEPS,
                 doppler_scale=0xFF, power_shift=0, doppler_test=1, range_test=1, peak_test=1,
                 doppler_mode=rm.CELL_AVERAGE, range_mode=rm.GREATEST_OF, doppler_guard=2,
                 doppler_train=4, range_guard=2, range_train=4, doppler_alpha=12 * 256,
                 range_alpha=12 * 256, min_range=1, max_range=r - 2, capacity=64,
                 tag=0xCFA00000 + frame)
        d["adc_addr"], d["chirp_stride"], d["chan_stride"] = targets_adc(
            scene, n, n, c, c, a, targets, snr_db, noise=4000)
        d["range_cube_addr"] = scene.alloc(4 * n * c * a)
        d["doppler_cube_addr"] = scene.alloc(4 * c * a * r)
        d["power_map_addr"] = scene.alloc(4 * c * r)
        d["det_list_addr"] = scene.alloc(16 * 64)
        scene.push(d, targets=targets)
    scene.finish()
    return scene


def scene_cfar_capacity(build, seed):
    """Capacity 1 and 0 with many detections, and random test settings."""
    scene = Scene("cfar_capacity", build, seed)
    scene.setup()
    scene.push(small_good(scene, capacity=1, doppler_test=0, range_test=0, peak_test=0))
    scene.push(small_good(scene, capacity=1))
    scene.push(small_good(scene, capacity=0, doppler_test=0, range_test=0, peak_test=0))
    for _ in range(3):
        scene.push(small_good(scene, r=24, min_range=int(scene.rng.integers(0, 4)),
                              max_range=int(scene.rng.integers(16, 24)), level=8000))
        sync(scene)
    scene.finish()
    return scene


# FIGURE SCENES
def perf_scene(name, build, seed, n, c, a, r, target=None):
    scene = Scene(name, build, seed)
    scene.burst_log = False
    scene.setup(tables="hann")
    d = scene.fields(n=n, ns=n, c=c, nc=c, a=a, r=r, level=6000)
    scene.push(d, target=target)
    scene.finish()
    return scene


def scene_perf_main(build, seed):
    return perf_scene("perf_main", build, seed, 256, 128, 16, 256, target=1_150_000)


def scene_perf_small_ends(build, seed):
    return perf_scene("perf_small_ends", build, seed, 16, 16, 4, 16)


def scene_perf_large_n(build, seed):
    return perf_scene("perf_large_n", build, seed, BUILDS[build]["max_n"], 16, 4, 64)


def scene_perf_large_c(build, seed):
    return perf_scene("perf_large_c", build, seed, 16, BUILDS[build]["max_c"], 4, 16)


def scene_perf_large_nc(build, seed):
    cfg = BUILDS[build]
    return perf_scene("perf_large_nc", build, seed, cfg["max_n"], cfg["max_c"], 4, cfg["max_n"])


def scene_bound(build, seed):
    """Frames one at a time, each timed from its fetch to its interrupt."""
    scene = Scene("bound", build, seed)
    scene.setup()
    specs = [dict(n=16, ns=16, c=16, nc=16, a=1, r=8), dict(n=64, ns=40, c=32, nc=20, a=3, r=32),
             dict(n=32, ns=32, c=16, nc=16, a=8, r=16, passes="d"),
             dict(n=128, ns=128, c=16, nc=16, a=1, r=8, passes="r", cfar=False),
             dict(n=128, ns=128, c=64, nc=64, a=8, r=128, level=4000)]
    for spec in specs:
        scene.push(scene.fields(**spec))
        sync(scene)
    bad = small_good(scene)
    scene.push(dict(bad, n=24))
    sync(scene)
    scene.push(dict(bad, adc_addr=scene.window[1] + 1 - 8))
    sync(scene)
    for buffer, direction in (("adc", "rd"), ("power_map", "wr")):
        d = small_good(scene, a=2)
        hit = d["adc_addr"] if buffer == "adc" else d["power_map_addr"] + 64
        scene.cmd(f"axi_error 0x{hit:x} 0x{hit + 7:x} {direction} slverr")
        scene.push(d, expect="bus_error", status=3 if direction == "rd" else 4, resp=2,
                   phase=phase_of(buffer, direction == "wr"))
        sync(scene)
        scene.cmd("axi_error_clear")

    # a frame aborted in its Doppler pass
    d = scene.fields(n=64, ns=64, c=32, nc=32, a=4, r=64)
    scene.cmd(f"watch_burst rd 0x{d['range_cube_addr']:x} 0x{d['range_cube_addr'] + 4 * 64 * 32 * 4 - 1:x}")
    scene.push(d, expect="aborted", phase=rm.PHASE_DOPPLER, started=True)
    scene.cmd(f"wait_watch {scene.limit}")
    scene.cmd("soft_reset")
    sync(scene)
    scene.finish()
    return scene


def scene_random_frames(build, seed, name="random_frames", latency=LATENCY, stall=STALL):
    """Legal frames of random sizes, layouts, scales and CFAR settings."""
    cfg = BUILDS[build]
    scene = Scene(name, build, seed)
    scene.setup(latency=latency, stall=stall)
    scene.bounded = stall <= 25
    rng = scene.rng
    for k in range(12):
        n = int(rng.choice([16, 32, 64, 128, cfg["max_n"]]))
        c = int(rng.choice([16, 32, cfg["max_c"]]))
        small = n * c > 8192
        a = int(rng.integers(1, 3 if small else 6))
        nc = int(rng.integers(1 if small else c // 2, (4 if small else c) + 1))
        r = 8 * int(rng.integers(1, min(n, 64) // 8 + 1))
        passes = str(rng.choice(["rd", "rd", "r", "d"]))
        cfar = "d" in passes and bool(rng.integers(0, 4))
        extra = dict(range_scale=int(rng.integers(0, 1 << 10)) | int(rng.integers(0, 2)) * ALL_STEPS,
                     doppler_scale=int(rng.integers(0, 1 << 8)) | int(rng.integers(0, 2)) * 0xFF,
                     power_shift=int(rng.integers(0, 32)))
        if cfar and r >= 8:
            guard = int(rng.integers(0, 5))
            trains = [t for t in (1, 2, 4, 8) if 2 * (guard + t) + 1 <= r]
            if trains:
                extra.update(range_guard=guard, range_train=int(rng.choice(trains)))
            else:
                extra.update(range_test=0)
        spec = dict(n=n, ns=int(rng.integers(1, n + 1)), c=c, nc=nc, a=a, r=r, passes=passes,
                    cube=bool(rng.integers(0, 2)), pmap=bool(rng.integers(0, 2)), cfar=cfar,
                    level=int(rng.choice([500, 8000, 32767])),
                    layout=str(rng.choice(["planar", "interleaved"])))
        d = scene.fields(**spec, **extra)
        if cfar:
            d.update(doppler_test=int(rng.integers(0, 2)), range_test=d.get("range_test", 1) * int(rng.integers(0, 2)),
                     peak_test=int(rng.integers(0, 2)), capacity=int(rng.integers(0, 40)))
            d["min_range"] = int(rng.integers(0, r))
            d["max_range"] = int(rng.integers(d["min_range"], r))
            d.setdefault("det_list_addr", scene.alloc(16 * 40))
        status = rm.check(rm.decode_desc(rm.encode_desc(d)), scene.window, cfg["max_n"], cfg["max_c"])
        if status != (rm.STATUS_OK, 0):
            raise ValueError(f"random frame {k} checks as {status}")
        scene.push(d)
        if k % 3 == 2:
            sync(scene)
    scene.finish()
    return scene


def scene_traffic_fast(build, seed):
    """Random frames on a memory that answers at once and never stalls."""
    return scene_random_frames(build, seed, "traffic_fast", latency=(0, 0), stall=0)


def scene_traffic_slow(build, seed):
    """Random frames beyond the bound's traffic: latency up to 200, half the cycles stalled."""
    return scene_random_frames(build, seed, "traffic_slow", latency=(1, 200), stall=50)


def scene_window_wrap(build, seed):
    """Buffers whose last byte would wrap past 2^40 lie outside a window reaching the top."""
    top = (1 << 40) - 1
    scene = Scene("window_wrap", build, seed, window=(WINDOW_BASE, top))
    scene.setup()
    base = small_good(scene)
    cases = [(rm.BUFFER_POWER_MAP, dict(power_map_addr=top + 1 - 0x200)),
             (rm.BUFFER_DETECTIONS, dict(det_list_addr=top + 1 - 8 * 16, capacity=9)),
             (rm.BUFFER_ADC, dict(adc_addr=(1 << 40) - (1 << 35), chirp_stride=0xFFFF_FFF8)),
             (rm.BUFFER_ADC, dict(adc_addr=top + 1 - 0x40, chan_stride=0x8000_0000))]
    for buffer, change in cases:
        d = dict(base, tag=int(scene.rng.integers(1, 1 << 32)), **change)
        got = rm.check(rm.decode_desc(rm.encode_desc(d)), scene.window, scene.cfg["max_n"],
                       scene.cfg["max_c"])
        if got != (rm.STATUS_WINDOW, buffer):
            raise ValueError(f"wrap case {change} checks as {got}")
        scene.push(d)
        scene.push(small_good(scene))
        sync(scene)
    scene.finish()
    return scene


# POINT TARGETS OVER THE SIZE RANGES
TARGET_NOISE = 4000.0      # complex rms of the ADC noise
TARGET_SNR_DB = 20.0       # processed SNR of every target
TARGET_OUTPUT_RMS = 256.0  # noise rms the scale masks aim for after each FFT
TARGET_ALPHA = 6 * 256


def hamming(length):
    if length == 1:
        return np.array([0x8000], dtype=np.int64)
    k = np.arange(length)
    return np.round(32768 * (0.54 - 0.46 * np.cos(2 * np.pi * k / (length - 1)))).astype(np.int64)


def load_windows(scene, ns, nc):
    """Hamming windows over exactly Ns and Nc entries, loaded while the engine is idle."""
    scene.cmd(f"wait_idle {scene.limit}")
    for table, values, store in ((0, hamming(ns), scene.range_table), (1, hamming(nc), scene.doppler_table)):
        store[:len(values)] = values
        scene.write("COEF_ADDR", table << 16)
        for value in values:
            scene.write("COEF_DATA", int(value))


def scale_for(sigma, window, size):
    """Mask of the first FFT steps to scale so that noise of rms sigma ends near the aim."""
    gain = sigma * np.sqrt(np.sum((window / 32768.0) ** 2))
    steps = int(np.clip(np.ceil(np.log2(max(gain / TARGET_OUTPUT_RMS, 1.0))), 0, size.bit_length() - 1))
    return (1 << steps) - 1, gain / 2 ** steps


def target_frame(scene, n, ns, c, nc, a, r, count=3):
    """A frame of point targets at the processed SNR, and the targets that must be found.

    The Hamming main lobe reaches 2*M/Ns bins to each side. When it covers the
    first training cell of an enabled test, the frame is checked bit for bit
    only and no target is returned.
    """
    lobe_r, lobe_d = 2 * n / ns, 2 * c / nc
    guard_d = min(rm.MAX_GUARD, int(np.ceil(lobe_d)))
    train_d = max(t for t in (1, 2, 4, 8) if 2 * (guard_d + t) + 1 <= c)
    guard_r = min(rm.MAX_GUARD, int(np.ceil(lobe_r)), (r - 3) // 2)
    train_r = max(t for t in (1, 2, 4) if 2 * (guard_r + t) + 1 <= r)
    clear = lobe_r <= guard_r + 0.5 and lobe_d <= guard_d + 0.5

    w_r, w_d = hamming(ns) / 32768.0, hamming(nc) / 32768.0
    range_scale, sigma_r = scale_for(TARGET_NOISE, hamming(ns), n)
    doppler_scale, _ = scale_for(sigma_r, hamming(nc), c)
    amplitude = (10 ** (TARGET_SNR_DB / 20) * TARGET_NOISE * np.sqrt(np.sum(w_r ** 2) * np.sum(w_d ** 2))
                 / (np.sum(w_r) * np.sum(w_d)))

    # targets kept out of each other's guard and training cells
    reach_r, reach_d = guard_r + train_r + lobe_r + 1, guard_d + train_d + lobe_d + 1
    targets = []
    for _ in range(50):
        t = (float(scene.rng.uniform(1, r - 2)), float(scene.rng.uniform(0, c)))
        apart = all(abs(t[0] - u[0]) > reach_r or min(abs(t[1] - u[1]), c - abs(t[1] - u[1])) > reach_d
                    for u in targets)
        if apart:
            targets.append(t)
        if len(targets) == count:
            break

    capacity = min(r * c, 4096)
    d = dict(n=n, ns=ns, c=c, nc=nc, channels=a, r_bins=r, range_pass=1, doppler_pass=1,
             write_doppler_cube=1, write_power_map=1, cfar=1, range_scale=range_scale,
             doppler_scale=doppler_scale, power_shift=0, doppler_test=1, range_test=1, peak_test=1,
             doppler_mode=rm.CELL_AVERAGE, range_mode=rm.GREATEST_OF if train_r >= 4 else rm.CELL_AVERAGE,
             doppler_guard=guard_d, doppler_train=train_d, range_guard=guard_r, range_train=train_r,
             doppler_alpha=TARGET_ALPHA, range_alpha=TARGET_ALPHA, min_range=0, max_range=r - 1,
             capacity=capacity, tag=int(scene.rng.integers(1, 1 << 32)))
    d["adc_addr"], d["chirp_stride"], d["chan_stride"] = targets_adc(
        scene, n, ns, c, nc, a, targets, 20 * np.log10(amplitude / TARGET_NOISE), noise=TARGET_NOISE)
    d["range_cube_addr"] = scene.alloc(4 * n * c * a)
    d["doppler_cube_addr"] = scene.alloc(4 * c * a * r)
    d["power_map_addr"] = scene.alloc(4 * c * r)
    d["det_list_addr"] = scene.alloc(16 * capacity)
    return d, targets if clear else []


def target_scene(name, build, seed, shapes):
    """Every shape (N, C, A, R) with Ns at N/2 and N and Nc at C/2 and C."""
    scene = Scene(name, build, seed)
    scene.setup(tables="unit")
    for n, c, a, r in shapes:
        for ns, nc in ((n, c), (n // 2, c), (n, c // 2), (n // 2, c // 2)):
            load_windows(scene, ns, nc)
            d, targets = target_frame(scene, n, ns, c, nc, a, r)
            scene.push(d, targets=targets)
    scene.finish()
    return scene


def scene_targets_small(build, seed):
    return target_scene("targets_small", build, seed, [(16, 16, 1, 8), (16, 16, 4, 16), (64, 32, 8, 64)])


def scene_targets_large(build, seed):
    cfg = BUILDS[build]
    return target_scene("targets_large", build, seed, [(cfg["max_n"], 16, 1, 16), (cfg["max_n"], 16, 2, cfg["max_n"]),
                                                       (32, cfg["max_c"], 2, 8)])


# ONE SAMPLE OR ONE CHIRP
def scene_rd4_ends(build, seed):
    """Ns = 1 and Nc = 1, with records, against the model bit for bit."""
    cfg = BUILDS[build]
    scene = Scene("rd4_ends", build, seed)
    scene.setup()
    loose = dict(doppler_alpha=0x100, range_alpha=0x100, doppler_mode=rm.CELL_AVERAGE,
                 range_mode=rm.CELL_AVERAGE)
    specs = [dict(n=16, ns=1, c=16, nc=16, a=2, r=16),
             dict(n=16, ns=1, c=16, nc=16, a=2, r=16, **loose),
             dict(n=16, ns=16, c=16, nc=1, a=2, r=16),
             dict(n=16, ns=16, c=16, nc=1, a=2, r=16, **loose),
             dict(n=16, ns=1, c=16, nc=1, a=1, r=8, **loose),
             dict(n=16, ns=1, c=16, nc=1, a=3, r=16, layout="interleaved"),
             dict(n=cfg["max_n"], ns=1, c=16, nc=8, a=1, r=24, **loose),
             dict(n=32, ns=17, c=cfg["max_c"], nc=1, a=3, r=32, **loose),
             dict(n=32, ns=32, c=32, nc=1, a=2, r=16, passes="d", **loose),
             dict(n=64, ns=1, c=16, nc=5, a=2, r=8, passes="r", cfar=False)]
    for k, spec in enumerate(specs):
        scene.push(scene.fields(**spec))
        if k % 3 == 2:
            sync(scene)
    scene.finish()
    return scene


# BUS ERRORS AT THE ENDS OF EACH BUFFER
def error_words(d, buffer, direction, records):
    """Addresses of a word in the first, a middle and the last burst that a pass moves in a buffer."""
    n, c, nc, a, r = d["n"], d["c"], d["nc"], d["channels"], d["r_bins"]
    if buffer == "adc":
        beats = (d["ns"] + 1) // 2

        def adc(channel, chirp, beat):
            return d["adc_addr"] + chirp * d["chirp_stride"] + channel * d["chan_stride"] + 8 * beat
        return [adc(0, 0, 0), adc(a // 2, nc // 2, beats // 2), adc(a - 1, nc - 1, beats - 1)]
    if buffer == "range_cube":
        def cube(channel, chirp, index):
            return d["range_cube_addr"] + 4 * ((channel * c + chirp) * n + index)
        if direction == "wr":
            return [cube(0, 0, 0), cube(a // 2, nc // 2, n // 2), cube(a - 1, nc - 1, n - 2)]
        return [cube(0, 0, 0), cube(a // 2, nc // 2, 8 * (r // 16)), cube(a - 1, nc - 1, r - 2)]
    first, length = {"doppler_cube": (d["doppler_cube_addr"], 4 * c * a * r),
                     "power_map": (d["power_map_addr"], 4 * c * r),
                     "det_list": (d["det_list_addr"], 16 * records)}[buffer]
    return [first, first + length // 2 // 8 * 8, first + length - 8]


def rerun(scene, d):
    """The same frame on a copy of its input, with fresh output buffers."""
    again = dict(d, tag=int(scene.rng.integers(1, 1 << 32)))
    adc = {b: (first, length) for b, first, length in rm.buffer_extents(rm.decode_desc(rm.encode_desc(d)))}
    first, length = adc[rm.BUFFER_ADC]
    again["adc_addr"] = scene.alloc(length)
    scene.mem.write(again["adc_addr"], scene.mem.read_bytes(first, length))
    again["range_cube_addr"] = scene.alloc(4 * d["n"] * d["c"] * d["channels"])
    again["doppler_cube_addr"] = scene.alloc(4 * d["c"] * d["channels"] * d["r_bins"])
    again["power_map_addr"] = scene.alloc(4 * d["c"] * d["r_bins"])
    again["det_list_addr"] = scene.alloc(16 * d["capacity"])
    return again


def error_ends_scene(name, build, seed, buffers):
    """buffers: (buffer, direction); each with SLVERR and DECERR at its first, middle and last burst,
    followed at once by the same frame on a copy of its input."""
    scene = Scene(name, build, seed)
    scene.setup()
    for buffer, direction in buffers:
        for position in range(3):
            for resp in ("slverr", "decerr"):
                d = scene.fields(n=32, ns=27, c=16, nc=12, a=3, r=24, doppler_test=0, range_test=0,
                                 peak_test=0, capacity=24)
                hit = error_words(d, buffer, direction, 24)[position]
                scene.cmd(f"axi_error 0x{hit:x} 0x{hit + 7:x} {direction} {resp}")
                status = rm.STATUS_READ_ERROR if direction == "rd" else rm.STATUS_WRITE_ERROR
                scene.push(d, expect="bus_error", status=status, resp=2 if resp == "slverr" else 3,
                           phase=phase_of(buffer, direction == "wr"))
                scene.push(rerun(scene, d))
                sync(scene)
                scene.cmd("axi_error_clear")
    scene.finish()
    return scene


def scene_error_ends_range(build, seed):
    return error_ends_scene("error_ends_range", build, seed, [("adc", "rd"), ("range_cube", "wr")])


def scene_error_ends_doppler(build, seed):
    return error_ends_scene("error_ends_doppler", build, seed, [
        ("range_cube", "rd"), ("doppler_cube", "wr"), ("power_map", "wr"), ("det_list", "wr")])


# SOFT RESET IN EVERY PHASE
def scene_soft_reset_phases(build, seed):
    """Soft reset in the fetch, the range pass, the drain after it, the Doppler pass, the last
    drain and between the last write response and the post, with two frames queued behind.
    The access right after the end alternates between a STATUS read and a push."""
    scene = Scene("soft_reset_phases", build, seed)
    scene.setup()
    n, c, nc, a, r = 64, 32, 32, 2, 32
    cases = (("fetch", rm.PHASE_FETCH), ("range", rm.PHASE_RANGE), ("range_drain", rm.PHASE_RANGE),
             ("doppler", rm.PHASE_DOPPLER), ("last_drain", rm.PHASE_DOPPLER), ("complete", rm.PHASE_DOPPLER))
    for k, (where, phase) in enumerate(cases):
        # every cell is a detection, so the last record is the frame's last write
        running = scene.fields(n=n, ns=n, c=c, nc=nc, a=a, r=r, doppler_test=0, range_test=0,
                               peak_test=0, capacity=r * c)
        addr = scene.descriptor(running)
        queued = [small_good(scene) for _ in range(2)]
        cube = running["range_cube_addr"]
        last_record = running["det_list_addr"] + 16 * r * c - 1
        if where == "fetch":
            scene.cmd(f"watch_burst rd 0x{addr:x} 0x{addr + 63:x}")
        elif where == "range":
            scene.cmd(f"watch_burst rd 0x{running['adc_addr']:x} 0x{running['adc_addr']:x}")
        elif where == "range_drain":
            last = cube + 4 * (((a - 1) * c + nc - 1) * n + n) - 1
            scene.cmd(f"watch_cover wr 0x{last:x} 0x{last:x}")
        elif where == "doppler":
            middle = cube + 4 * ((1 * c + nc // 2) * n + r // 2)
            scene.cmd(f"watch_cover rd 0x{middle:x} 0x{middle:x}")
        else:
            scene.cmd(f"watch_cover wr 0x{last_record:x} 0x{last_record:x}")
        scene.push(running, expect="aborted", addr=addr, phase=phase, started=True)
        for d in queued:
            scene.push(d, expect="aborted", phase=rm.PHASE_FETCH, started=False)
        scene.cmd(f"wait_watch {scene.limit}")
        scene.cmd("soft_reset_after_b 10000" if where == "complete" else "soft_reset")
        kind = ("status", "push")[k % 2]
        scene.push(small_good(scene), command=f"soft_reset_end {kind} 100000 0x{{addr:x}}")
        sync(scene)
    scene.finish()
    return scene


# FULL QUEUES
def scene_queues_full(build, seed):
    """A full descriptor queue behind a running frame, then completions left unpopped until
    the completion queue is full, then drained."""
    cfg = BUILDS[build]
    depth = cfg["compl_depth"]
    scene = Scene("queues_full", build, seed)
    scene.setup()
    scene.cmd("collect 0")
    refused = 0

    # running frame and a full queue behind it
    accepted = min(depth, cfg["desc_depth"] + 1)
    scene.push(scene.fields(n=64, ns=64, c=32, nc=32, a=2, r=32))
    for _ in range(accepted - 1):
        scene.push(small_good(scene))
    scene.read("STATUS", (accepted - 1) << 8 | 1, 0xFF03)
    for _ in range(3):
        scene.push(small_good(scene), err=1)
        refused += 1
    scene.read("REFUSED", refused)

    # completions waiting up to the depth
    scene.cmd(f"wait_idle {scene.limit}")
    scene.read("STATUS", depth << 12, 0xFF0F)
    scene.read("FRAMES", depth)
    for _ in range(2):
        scene.push(small_good(scene), err=1)
        refused += 1
    scene.read("REFUSED", refused)

    # one pop makes room for one frame, whose completion fills the queue again
    scene.cmd("pop_compl")
    scene.push(small_good(scene))
    scene.push(small_good(scene), err=1)
    refused += 1
    scene.cmd(f"wait_idle {scene.limit}")
    scene.read("STATUS", depth << 12, 0xFF0F)
    scene.push(small_good(scene), err=1)
    refused += 1

    # drain, then a frame as usual
    scene.write("IRQ_STATUS", 3)
    scene.cmd("collect 1")
    scene.cmd("drain")
    scene.read("STATUS", 0, 0xFF0F)
    scene.read("REFUSED", refused)
    scene.read("FRAMES", depth + 1)
    scene.push(small_good(scene))
    scene.finish()
    return scene


def scene_perf_cfar_bound(build, seed):
    """A frame of one channel bound by the CFAR, R = N."""
    cfg = BUILDS[build]
    return perf_scene("perf_cfar_bound", build, seed, cfg["max_n"], cfg["max_c"], 1, cfg["max_n"])
