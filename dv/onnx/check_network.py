#!/usr/bin/env python3
"""Compare the reference model's encoder with onnxruntime on a QLinearMatMul graph."""

import argparse
import ctypes
import os
import subprocess
import sys
import tempfile

import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper, numpy_helper

HIDDEN = 32
MAX_CHANNELS = 64
MAX_LATENT = 16

# Bias columns: BIG_COLUMNS inputs that read 127 after the zero point and one that reads 1
ZERO_POINT = 128
BIG_COLUMNS = 521
BIAS_COLUMNS = BIG_COLUMNS + 1
MAX_SHIFT = 16

# 5% is still 400 values in a latent-8 set, and well below the 12% of the weakest set
MIN_INSIDE = 0.05

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL_DIR = os.path.join(HERE, "..", "model")


def build_model_library(build_dir):
    library = os.path.join(build_dir, "libsae_model.so")
    subprocess.run(["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-o", library,
                    os.path.join(MODEL_DIR, "sae_model.c")], check=True)
    return ctypes.CDLL(library)


def bias_digits(bias):
    """Splits a bias into int8 weights on the bias columns: 127 * sum(big) + small."""
    small = ((bias + 63) % 127) - 63
    rest = (bias - small) // 127
    big = np.zeros(BIG_COLUMNS, dtype=np.int64)
    sign = 1 if rest >= 0 else -1
    full, part = divmod(abs(rest), 127)
    big[:full] = 127 * sign
    if full < BIG_COLUMNS:
        big[full] = part * sign
    assert 127 * big.sum() + small == bias
    return np.append(big, small).astype(np.int8)


def layer(graph_nodes, initializers, name, input_name, weights, words):
    """One layer on int32 values, fed to QLinearMatMul as uint8 with zero point 128."""
    inputs, outputs = weights.shape[1], weights.shape[0]
    bias = np.array([((w & 0xFFFFFF) ^ 0x800000) - 0x800000 for w in words], dtype=np.int64)
    mult = np.array([(w >> 24) & 0xFFFF for w in words], dtype=np.float64)
    shift = np.array([(w >> 40) & 0x1F for w in words], dtype=np.int64)
    relu = np.array([(w >> 45) & 1 for w in words], dtype=np.int64)
    assert shift.max() <= MAX_SHIFT

    matrix = np.zeros((inputs + BIAS_COLUMNS, outputs), dtype=np.int8)
    matrix[:inputs, :] = weights.T
    for j in range(outputs):
        matrix[inputs:, j] = bias_digits(int(bias[j]))
    scale = (mult / np.power(2.0, shift)).astype(np.float32)
    assert np.all(scale.astype(np.float64) * np.power(2.0, shift) == mult)

    constants = np.full((1, BIAS_COLUMNS), ZERO_POINT + 127, dtype=np.uint8)
    constants[0, -1] = ZERO_POINT + 1
    lower = np.where(relu == 1, 0, -128).astype(np.int32)

    def const(suffix, value):
        initializers.append(numpy_helper.from_array(value, f"{name}_{suffix}"))
        return f"{name}_{suffix}"

    graph_nodes += [
        helper.make_node("Add", [input_name, const("offset", np.array(ZERO_POINT, np.int32))],
                         [f"{name}_shifted"]),
        helper.make_node("Cast", [f"{name}_shifted"], [f"{name}_u8"], to=TensorProto.UINT8),
        helper.make_node("Shape", [input_name], [f"{name}_shape"], end=1),
        helper.make_node("Concat", [f"{name}_shape", const("width", np.array([BIAS_COLUMNS], np.int64))],
                         [f"{name}_cshape"], axis=0),
        helper.make_node("Expand", [const("constants", constants), f"{name}_cshape"], [f"{name}_bias_in"]),
        helper.make_node("Concat", [f"{name}_u8", f"{name}_bias_in"], [f"{name}_in"], axis=1),
        helper.make_node("QLinearMatMul",
                         [f"{name}_in", const("a_scale", np.array(1.0, np.float32)),
                          const("a_zero", np.array(ZERO_POINT, np.uint8)),
                          const("b", (matrix.astype(np.int16) + ZERO_POINT).astype(np.uint8)),
                          const("b_scale", scale),
                          const("b_zero", np.full(outputs, ZERO_POINT, np.uint8)),
                          const("y_scale", np.array(1.0, np.float32)),
                          const("y_zero", np.array(ZERO_POINT, np.uint8))],
                         [f"{name}_q"]),
        helper.make_node("Cast", [f"{name}_q"], [f"{name}_wide"], to=TensorProto.INT32),
        helper.make_node("Sub", [f"{name}_wide", const("zero_point", np.array(ZERO_POINT, np.int32))],
                         [f"{name}_signed"]),
        helper.make_node("Max", [f"{name}_signed", const("lower", lower)], [f"{name}_out"]),
    ]
    return f"{name}_out"


def build_graph(channels, latent, w1, w2, bias1, bias2):
    nodes, initializers = [], []
    nodes.append(helper.make_node("Cast", ["act"], ["act_wide"], to=TensorProto.INT32))
    hidden = layer(nodes, initializers, "l1", "act_wide", w1[:, :channels], bias1)
    latent_out = layer(nodes, initializers, "l2", hidden, w2[:latent, :], bias2[:latent])
    nodes += [
        helper.make_node("Identity", [hidden], ["hidden"]),
        helper.make_node("Identity", [latent_out], ["latent"]),
    ]
    graph = helper.make_graph(
        nodes, "sae_encoder",
        [helper.make_tensor_value_info("act", TensorProto.UINT8, [None, channels])],
        [helper.make_tensor_value_info("hidden", TensorProto.INT32, [None, HIDDEN]),
         helper.make_tensor_value_info("latent", TensorProto.INT32, [None, latent])],
        initializers)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 21)])
    model.ir_version = 10
    onnx.checker.check_model(model)
    return model


def random_bias_words(rng, count, matched):
    """Bias words; matched ones scale typical sums into the INT8 range."""
    words = []
    for _ in range(count):
        kind = int(rng.integers(0, 4)) if not matched else int(rng.integers(2, 4))
        if kind == 0:
            bias, mult, shift = int(rng.integers(-(1 << 23), 1 << 23)), int(rng.integers(0, 1 << 16)), \
                int(rng.integers(0, MAX_SHIFT + 1))
        elif kind == 1:
            bias, mult, shift = int(rng.integers(-(1 << 14), 1 << 14)), int(rng.integers(0, 1 << 16)), \
                int(rng.integers(0, MAX_SHIFT + 1))
        elif kind == 2:
            bias, mult, shift = int(rng.integers(-(1 << 14), 1 << 14)), int(rng.integers(20, 400)), \
                int(rng.integers(14, MAX_SHIFT + 1))
        else:
            bias, mult, shift = int(rng.integers(-(1 << 10), 1 << 10)), int(rng.integers(1, 5)), \
                int(rng.integers(9, 13))
        relu = int(rng.integers(0, 2))
        reserved = int(rng.integers(0, 1 << 18))
        words.append((bias & 0xFFFFFF) | (mult << 24) | (shift << 40) | (relu << 45) | (reserved << 46))
    return words


def random_activations(rng, count, channels):
    act = rng.integers(0, 128, size=(count, channels)).astype(np.uint8)
    sparse = rng.random((count, channels)) < 0.7
    act[: count // 3][sparse[: count // 3]] = 0
    act[count // 3: count // 3 + count // 10] = 127
    act[-count // 10:] = rng.choice(np.array([0, 1, 126, 127], np.uint8), size=(count // 10, channels))
    return act


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--inputs", type=int, default=10000)
    parser.add_argument("--sets", type=int, default=10)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    builds = [(64, 16), (64, 12), (64, 8), (48, 12), (32, 8)]
    failures = 0
    compared = 0
    limits_only = []
    per_set = args.inputs // args.sets

    with tempfile.TemporaryDirectory() as build_dir:
        library = build_model_library(build_dir)
        network = library.sae_network
        network.restype = None
        i8p = ctypes.POINTER(ctypes.c_int8)
        u8p = ctypes.POINTER(ctypes.c_uint8)
        u64p = ctypes.POINTER(ctypes.c_uint64)
        network.argtypes = [ctypes.c_int, ctypes.c_int, i8p, i8p, u64p, u64p, u8p, i8p, i8p]

        for index in range(args.sets):
            channels, latent = builds[index % len(builds)]
            w1 = rng.integers(-128, 128, size=(HIDDEN, MAX_CHANNELS)).astype(np.int8)
            w2 = rng.integers(-128, 128, size=(MAX_LATENT, HIDDEN)).astype(np.int8)
            if index % 3 == 1:
                w1 = (w1 // 16).astype(np.int8)
            matched = index % 8 != 0
            bias1 = np.array(random_bias_words(rng, HIDDEN, matched), dtype=np.uint64)
            bias2 = np.array(random_bias_words(rng, MAX_LATENT, matched), dtype=np.uint64)

            model = build_graph(channels, latent, w1, w2, [int(w) for w in bias1], [int(w) for w in bias2])
            session = ort.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
            act = random_activations(rng, per_set, channels)
            hidden_ort, latent_ort = session.run(None, {"act": act})

            act_full = np.zeros((per_set, MAX_CHANNELS), dtype=np.uint8)
            act_full[:, :channels] = act
            hidden_c = np.zeros(HIDDEN, dtype=np.int8)
            latent_c = np.zeros(MAX_LATENT, dtype=np.int8)
            w1_c = np.ascontiguousarray(w1)
            w2_c = np.ascontiguousarray(w2)
            inside = 0
            for n in range(per_set):
                row = np.ascontiguousarray(act_full[n])
                network(channels, latent, w1_c.ctypes.data_as(i8p), w2_c.ctypes.data_as(i8p),
                        bias1.ctypes.data_as(u64p), bias2.ctypes.data_as(u64p), row.ctypes.data_as(u8p),
                        hidden_c.ctypes.data_as(i8p), latent_c.ctypes.data_as(i8p))
                compared += 1
                inside += int(np.sum((latent_c[:latent] > -128) & (latent_c[:latent] < 127) & (latent_c[:latent] != 0)))
                if not (np.array_equal(hidden_c.astype(np.int32), hidden_ort[n]) and
                        np.array_equal(latent_c[:latent].astype(np.int32), latent_ort[n])):
                    failures += 1
                    if failures <= 5:
                        print(f"set {index} input {n}: model {latent_c[:latent].tolist()} "
                              f"onnxruntime {latent_ort[n].tolist()}")
            share = inside / (per_set * latent)
            print(f"set {index}: {channels} channels, latent {latent}, {per_set} inputs, "
                  f"{share:.0%} of latent values nonzero and unsaturated")
            if share < MIN_INSIDE:
                limits_only.append(index)

    print(f"{compared - failures} passed, {failures} failed")
    for index in limits_only:
        print(f"set {index} checks only the limits: fewer than {MIN_INSIDE:.0%} of its latent values "
              f"are nonzero and unsaturated")
    passed = failures == 0 and compared > 0 and not limits_only
    print("RESULT: PASS" if passed else "RESULT: FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
