#!/usr/bin/env python3
"""Cross-checks the C reference model against SciPy's cKDTree and NumPy."""

import argparse
import ctypes
import math
import os
import subprocess
import sys

import numpy as np
from scipy.spatial import cKDTree

HERE = os.path.dirname(os.path.abspath(__file__))

SCENES = [
    # kind, points, seed, format, samples, group size
    ("street", 3000, 1, 0, 200, 32),
    ("street", 2000, 5, 1, 150, 64),
    ("drops", 2500, 2, 0, 120, 16),
    ("limits", 1500, 3, 0, 100, 16),
    ("duplicates", 1200, 4, 1, 200, 24),
    ("radius_edge", 1200, 6, 0, 80, 64),
    ("one_cube", 800, 7, 0, 100, 64),
]


class Scene(ctypes.Structure):
    _fields_ = [
        ("kind", ctypes.c_int),
        ("format", ctypes.c_int),
        ("n", ctypes.c_uint32),
        ("scale", ctypes.c_int),
        ("origin", ctypes.c_int * 3),
        ("start_hint", ctypes.c_uint32),
        ("radius2_hint", ctypes.c_uint32),
        ("record_bytes", ctypes.c_size_t),
        ("size", ctypes.c_size_t),
        ("bytes", ctypes.POINTER(ctypes.c_uint8)),
    ]


def build_library(build_dir):
    os.makedirs(build_dir, exist_ok=True)
    library = os.path.join(build_dir, "libhfps_ref.so")
    sources = [os.path.join(HERE, "hfps_ref.c"), os.path.join(HERE, "scene.c")]
    subprocess.run(
        ["gcc", "-O2", "-shared", "-fPIC", "-o", library] + sources + ["-lm"], check=True
    )
    lib = ctypes.CDLL(library)
    u32, i32, u64 = ctypes.c_uint32, ctypes.c_int, ctypes.c_uint64
    lib.scene_make.argtypes = [ctypes.POINTER(Scene), i32, u32, u64, i32]
    lib.ref_ingest.argtypes = [ctypes.POINTER(ctypes.c_uint8), u32, i32, i32, ctypes.POINTER(i32)]
    for name in ("ref_admitted_count", "ref_crop_drops", "ref_nan_drops", "ref_sample_count"):
        getattr(lib, name).restype = u32
    lib.ref_admitted.argtypes = [u32]
    lib.ref_coord.argtypes = [u32, i32]
    lib.ref_coord.restype = u32
    lib.ref_dist2.argtypes = [u32, u32]
    lib.ref_dist2.restype = u64
    lib.ref_fps.argtypes = [u32, u32]
    lib.ref_sample.argtypes = [u32]
    lib.ref_sample.restype = u32
    lib.ref_ball.argtypes = [u32, u32]
    lib.ref_knn.argtypes = [u32]
    lib.ref_group.argtypes = [u32, u32]
    lib.ref_group.restype = u32
    return lib


def quantize(raw, fmt, scale, origin):
    """Independent quantization of the records in NumPy."""
    if fmt == 0:
        with np.errstate(invalid="ignore"):
            records = np.frombuffer(raw, dtype="<f4").reshape(-1, 4)[:, :3].astype(np.float64)
        finite = np.all(np.isfinite(records), axis=1)
        with np.errstate(invalid="ignore", over="ignore"):
            q = np.rint(np.ldexp(records, scale)) - np.array(origin, dtype=np.float64)
    else:
        records = np.frombuffer(raw, dtype="<i2").reshape(-1, 4)[:, :3].astype(np.float64)
        finite = np.ones(len(records), dtype=bool)
        q = records - np.array(origin, dtype=np.float64)
    limits = np.array([32768.0, 32768.0, 2048.0])
    with np.errstate(invalid="ignore"):
        inside = np.all((q >= 0) & (q < limits), axis=1)
    admitted = finite & inside
    q = np.where(admitted[:, None], q, 0).astype(np.int64)
    return q, admitted, int(np.sum(~finite)), int(np.sum(finite & ~inside))


def naive_fps(points, admitted, start, m):
    indices = np.nonzero(admitted)[0]
    coords = points[indices]
    nearest = np.full(len(indices), np.iinfo(np.int64).max, dtype=np.int64)
    taken = np.zeros(len(indices), dtype=bool)
    position = int(np.searchsorted(indices, start))
    samples = [start]
    for _ in range(1, m):
        taken[position] = True
        delta = coords - coords[position]
        nearest = np.minimum(nearest, np.sum(delta * delta, axis=1))
        candidates = np.where(taken, -1, nearest)
        position = int(np.argmax(candidates))  # first maximum, the lowest index
        samples.append(int(indices[position]))
    return samples


class Checker:
    def __init__(self):
        self.failures = 0

    def check(self, ok, label):
        print(("PASS " if ok else "FAIL ") + label)
        if not ok:
            self.failures += 1


def run_scene(lib, checker, kind, n, seed, fmt, m, k):
    label = f"{kind} n={n} seed={seed} format={fmt}"
    scene = Scene()
    kinds = ["street", "one_cube", "duplicates", "limits", "radius_edge", "uniform", "drops"]
    if lib.scene_make(ctypes.byref(scene), kinds.index(kind), n, seed, fmt) != 0:
        checker.check(False, f"{label}: scene generation")
        return
    raw = ctypes.string_at(scene.bytes, scene.size)
    origin = (ctypes.c_int * 3)(*scene.origin)
    lib.ref_ingest(scene.bytes, scene.n, scene.format, scene.scale, origin)

    # quantization
    q, admitted, nan_drops, crop_drops = quantize(raw, fmt, scene.scale, list(scene.origin))
    model_admitted = np.array([lib.ref_admitted(i) != 0 for i in range(n)])
    model_q = np.array([[lib.ref_coord(i, a) for a in range(3)] for i in range(n)], dtype=np.int64)
    checker.check(
        np.array_equal(model_admitted, admitted)
        and np.array_equal(model_q[admitted], q[admitted])
        and lib.ref_nan_drops() == nan_drops
        and lib.ref_crop_drops() == crop_drops,
        f"{label}: quantization ({int(admitted.sum())} admitted, {crop_drops} crop, "
        f"{nan_drops} NaN drops)",
    )

    indices = np.nonzero(admitted)[0]
    points = q[indices].astype(np.float64)
    tree = cKDTree(points)

    # squared distances against the tree's nearest neighbours
    rng = np.random.default_rng(seed)
    probes = rng.choice(indices, size=min(200, len(indices)), replace=False)
    distance_ok = True
    for probe in probes:
        distances, found = tree.query(q[probe].astype(np.float64), k=min(8, len(indices)))
        for d, j in zip(np.atleast_1d(distances), np.atleast_1d(found)):
            if lib.ref_dist2(int(probe), int(indices[j])) != int(round(d * d)):
                distance_ok = False
    far = rng.choice(indices, size=(200, 2))
    for a, b in far:
        exact = int(np.sum((q[a] - q[b]) ** 2))
        if lib.ref_dist2(int(a), int(b)) != exact:
            distance_ok = False
    checker.check(distance_ok, f"{label}: squared distances")

    # sampling against a naive implementation
    start = scene.start_hint if admitted[scene.start_hint] else int(indices[0])
    m = min(m, len(indices))
    status = lib.ref_fps(start, m)
    model_samples = [lib.ref_sample(j) for j in range(m)]
    checker.check(
        status == 0 and model_samples == naive_fps(q, admitted, start, m),
        f"{label}: FPS of {m} samples",
    )

    # ball membership
    radius2 = scene.radius2_hint
    lib.ref_ball(radius2, k)
    ball_ok = True
    for j, center in enumerate(model_samples):
        near = tree.query_ball_point(q[center].astype(np.float64), math.sqrt(radius2) * (1 + 1e-9))
        members = sorted(
            int(indices[i]) for i in near if int(np.sum((q[indices[i]] - q[center]) ** 2)) <= radius2
        )
        row = members[:k] + [members[0]] * max(0, k - len(members))
        if [lib.ref_group(j, s) for s in range(k)] != row:
            ball_ok = False
    checker.check(ball_ok, f"{label}: ball query r2={radius2} k={k}")

    # nearest neighbours
    lib.ref_knn(k)
    knn_ok = True
    kk = min(k, len(indices))
    for j, center in enumerate(model_samples):
        distances, _ = tree.query(q[center].astype(np.float64), k=kk)
        tree_d2 = sorted(int(round(d * d)) for d in np.atleast_1d(distances))
        row = [lib.ref_group(j, s) for s in range(k)]
        row_d2 = [lib.ref_dist2(center, i) for i in row[:kk]]
        keys = [(lib.ref_dist2(center, i), i) for i in row[:kk]]
        if row_d2 != tree_d2 or keys != sorted(keys) or row[kk:] != [row[0]] * (k - kk):
            knn_ok = False
    checker.check(knn_ok, f"{label}: kNN k={k}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", "build/model"))
    args = parser.parse_args()
    lib = build_library(args.build)
    checker = Checker()
    for kind, n, seed, fmt, m, k in SCENES:
        run_scene(lib, checker, kind, n, seed, fmt, m, k)
    if checker.failures:
        print(f"FAIL: {checker.failures} checks failed")
        return 1
    print("PASS: model agrees with cKDTree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
