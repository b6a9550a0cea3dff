"""Jobs for the top-level testbench in a file, the testbench run, and its outputs and records read back."""

import os
import pathlib
import struct
import subprocess
import sys
from dataclasses import dataclass, field

import numpy as np

DIR_UL = 0
DIR_DL = 1
ALG_MMSE = 0
ALG_ZF = 1
ALG_RZF = 2
ALGORITHMS = ("MMSE", "ZF", "RZF")

JOB_MAGIC = b"LMJOBS1\0"
RESULT_MAGIC = b"LMRES1\0\0"

USER_ZERO_BLOCK = 1 << 2
FLAG_FAILED = 1 << 0


def lanes_of(re, im):
    """Complex int16 samples packed as stream lanes, I in the low half."""
    re = np.asarray(re, dtype=np.int64).astype(np.int16).view(np.uint16).astype(np.uint32)
    im = np.asarray(im, dtype=np.int64).astype(np.int16).view(np.uint16).astype(np.uint32)
    return re | (im << 16)


def lane_values(lanes):
    """Stream lanes as complex values."""
    lanes = np.asarray(lanes, dtype=np.uint32)
    re = (lanes & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.float64)
    im = (lanes >> 16).astype(np.uint16).view(np.int16).astype(np.float64)
    return re + 1j * im


def lanes_saturated(lanes):
    """True where either component sits at an int16 rail."""
    lanes = np.asarray(lanes, dtype=np.uint32)
    re = (lanes & 0xFFFF).astype(np.uint16).view(np.int16)
    im = (lanes >> 16).astype(np.uint16).view(np.int16)
    return (re >= 32767) | (re <= -32768) | (im >= 32767) | (im <= -32768)


@dataclass
class TopJob:
    direction: int
    algorithm: int
    m: int
    k: int
    nb: int
    nsc: int
    nsym: int
    nt: int
    noise_var: int
    reg_term: int
    out_shift: int
    h: np.ndarray  # (blocks, 64, 16, 2) int16
    res: np.ndarray  # (nsym, nsc, lanes) uint32, lanes 32 ceil(M/32) uplink or 16 downlink
    label: str = ""

    @property
    def nfb(self):
        return -(-self.nsc // self.nb)

    @property
    def blocks(self):
        return self.nfb * -(-self.nsym // self.nt)

    @property
    def in_lanes(self):
        return 32 * -(-self.m // 32) if self.direction == DIR_UL else 16

    @property
    def out_lanes(self):
        return 16 if self.direction == DIR_UL else 32 * -(-self.m // 32)

    def text(self):
        return (f"{'UL' if self.direction == DIR_UL else 'DL'} {ALGORITHMS[self.algorithm]} M {self.m} K {self.k} "
                f"nv {self.noise_var} reg {self.reg_term} shift {self.out_shift}")


@dataclass
class Record:
    values: np.ndarray  # float64 of the FP32 values
    value_bits: np.ndarray
    dead: int
    weak: int
    retries: int
    flags: int
    s: int

    @property
    def failed(self):
        return bool(self.flags & FLAG_FAILED)


@dataclass
class JobResult:
    status: int
    outputs: np.ndarray  # (res, out_lanes) uint32
    users: np.ndarray  # tuser of the first beat of each RE
    records: list = field(default_factory=list)

    @property
    def code(self):
        return (self.status >> 8) & 0xF

    @property
    def flags(self):
        return self.status >> 16


def parse_record(raw):
    bits = np.frombuffer(raw[:64], dtype="<u4").copy()
    dead, weak = struct.unpack_from("<HH", raw, 64)
    return Record(values=bits.view(np.float32).astype(np.float64), value_bits=bits, dead=dead, weak=weak,
                  retries=raw[68], flags=raw[69], s=raw[70])


def write_jobs(path, jobs):
    with open(path, "wb") as out:
        out.write(JOB_MAGIC)
        out.write(struct.pack("<i", len(jobs)))
        for job in jobs:
            out.write(struct.pack("<11i", job.direction, job.algorithm, job.m, job.k, job.nb, job.nsc, job.nsym,
                                  job.nt, job.noise_var, job.reg_term, job.out_shift))
            h = np.ascontiguousarray(job.h, dtype="<i2")
            if h.shape != (job.blocks, 64, 16, 2):
                raise ValueError(f"{job.text()}: H has shape {h.shape}, expected {(job.blocks, 64, 16, 2)}")
            out.write(h.tobytes())
            res = np.ascontiguousarray(job.res, dtype="<u4")
            if res.shape != (job.nsym, job.nsc, job.in_lanes):
                raise ValueError(f"{job.text()}: REs have shape {res.shape}")
            out.write(res.tobytes())


def read_results(path, jobs):
    data = pathlib.Path(path).read_bytes()
    if data[:8] != RESULT_MAGIC:
        raise RuntimeError(f"{path} is not a result file")
    (count,) = struct.unpack_from("<i", data, 8)
    if count != len(jobs):
        raise RuntimeError(f"{path} holds {count} jobs, {len(jobs)} were sent")
    offset = 12
    results = []
    for job in jobs:
        status, res = struct.unpack_from("<Ii", data, offset)
        offset += 8
        lanes = res * job.out_lanes
        outputs = np.frombuffer(data, dtype="<u4", count=lanes, offset=offset).reshape(res, job.out_lanes).copy()
        offset += 4 * lanes
        users = np.frombuffer(data, dtype="<i4", count=res, offset=offset).copy()
        offset += 4 * res
        records = []
        for _ in range(job.blocks):
            records.append(parse_record(data[offset:offset + 128]))
            offset += 128
        results.append(JobResult(status=status, outputs=outputs, users=users, records=records))
    if offset != len(data):
        raise RuntimeError(f"{path} holds {len(data) - offset} bytes more than expected")
    return results


def run_testbench(harness, test, seed, jobs, folder):
    """Runs the jobs through lm_top, which compares them bit for bit with the reference, and returns the results."""
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    job_file = folder / "jobs.bin"
    result_file = folder / "results.bin"
    result_file.unlink(missing_ok=True)
    write_jobs(job_file, jobs)
    env = dict(os.environ, LM_JOB_FILE=str(job_file), LM_RESULT_FILE=str(result_file))
    print(f"testbench {harness} --test {test} --seed {seed}: {len(jobs)} jobs", flush=True)
    passed = False
    with subprocess.Popen([harness, "--test", test, "--seed", str(seed)], env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True) as run:
        for line in run.stdout:
            sys.stdout.write(line)
            sys.stdout.flush()
            passed = passed or line.rstrip("\n") == f"TEST PASSED {test}"
    if run.returncode != 0 or not passed:
        raise RuntimeError(f"the testbench failed (exit {run.returncode}), so nothing was measured")
    return read_results(result_file, jobs)


def test_folder(name):
    return os.environ.get("LM_TEST_DIR", f"build/test/{name}")
