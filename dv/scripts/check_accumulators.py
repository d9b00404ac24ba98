#!/usr/bin/env python3
"""Recompute the testbench's 32-bit accumulators with ConvInteger and NumPy."""

import argparse
import glob
import os
import sys

try:
    import numpy as np
    import onnxruntime
    from onnx import TensorProto, helper
except ImportError as error:
    print(f"check_accumulators: cannot import {error.name}; install onnxruntime, onnx and numpy")
    sys.exit(1)


def read_case(path):
    fields = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] != "from":
                fields[parts[0]] = [int(value) for value in parts[1:]]
    (kind, height, width, in_channels, out_channels, rows, cols, stride, pad_top, pad_left,
     out_height, out_width) = fields["shape"]
    case = dict(kind=kind, height=height, width=width, in_channels=in_channels,
                out_channels=out_channels, rows=rows, cols=cols, stride=stride, pad_top=pad_top,
                pad_left=pad_left, out_height=out_height, out_width=out_width)
    case["input"] = np.array(fields.get("input", []), dtype=np.int8).reshape(height, width, in_channels)
    if kind == 1:
        weight_shape = (out_channels, rows, cols)
    else:
        weight_shape = (out_channels, rows, cols, in_channels)
    case["weight"] = np.array(fields.get("weight", []), dtype=np.int8).reshape(weight_shape)
    case["acc"] = np.array(fields.get("acc", []), dtype=np.int64).reshape(out_height, out_width, out_channels)
    case["post"] = fields.get("post")
    if case["post"] is not None:
        for name in ("bias", "scale", "shift"):
            case[name] = np.array(fields[name], dtype=np.int64)
        case["residual"] = np.array(fields.get("residual", []), dtype=np.int64)
        case["result"] = np.array(fields["result"], dtype=np.int64)
    with open(path) as handle:
        case["from"] = next((line.split()[1] for line in handle if line.startswith("from ")), None)
    return case


def post_process(case):
    """Bias, scale, rounding shift, residual, saturation, activation and pooling in NumPy."""
    act_mode, act_max, pool_mode, residual_enable = case["post"]
    total = wrap32(case["acc"] + case["bias"][None, None, :])
    product = total.astype(np.int64) * case["scale"][None, None, :].astype(np.int64)
    shift = np.broadcast_to(case["shift"][None, None, :], product.shape)
    with np.errstate(over="ignore"):
        rounding = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
        value = np.where(shift > 0, np.right_shift(product + rounding, shift), product)
    if residual_enable:
        value = value + case["residual"].reshape(value.shape)
    value = np.clip(value, -128, 127)
    if act_mode in (1, 2):
        value = np.maximum(value, 0)
    if act_mode == 2:
        value = np.minimum(value, act_max)
    if pool_mode:
        height, width = value.shape[0] // 2, value.shape[1] // 2
        windows = value[:2 * height, :2 * width].reshape(height, 2, width, 2, -1)
        if pool_mode == 1:
            value = windows.max(axis=(1, 3))
        else:
            value = np.right_shift(windows.sum(axis=(1, 3)) + 2, 2)
    return value.reshape(-1)


def padded_input(case):
    """Zero-pad and crop the input to exactly the window the outputs read."""
    need_height = (case["out_height"] - 1) * case["stride"] + case["rows"]
    need_width = (case["out_width"] - 1) * case["stride"] + case["cols"]
    window = np.zeros((need_height, need_width, case["in_channels"]), dtype=np.int8)
    for y in range(need_height):
        source_y = y - case["pad_top"]
        if not 0 <= source_y < case["height"]:
            continue
        for x in range(need_width):
            source_x = x - case["pad_left"]
            if 0 <= source_x < case["width"]:
                window[y, x] = case["input"][source_y, source_x]
    return window


def onnx_accumulators(case, window):
    channels = case["in_channels"]
    if case["kind"] == 1:
        weight = case["weight"].reshape(case["out_channels"], 1, case["rows"], case["cols"])
        group = channels
    else:
        weight = case["weight"].transpose(0, 3, 1, 2)
        group = 1
    inputs = [
        helper.make_tensor_value_info("x", TensorProto.INT8, [1, channels, window.shape[0], window.shape[1]]),
        helper.make_tensor_value_info("w", TensorProto.INT8, list(weight.shape)),
    ]
    output = helper.make_tensor_value_info("y", TensorProto.INT32, None)
    node = helper.make_node("ConvInteger", ["x", "w"], ["y"], strides=[case["stride"]] * 2, group=group)
    graph = helper.make_graph([node], "layer", inputs, [output])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 10)])
    model.ir_version = 8
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    result = session.run(None, {"x": window.transpose(2, 0, 1)[None].copy(), "w": weight.copy()})[0]
    return result[0].transpose(1, 2, 0).astype(np.int64)


def numpy_accumulators(case, window):
    stride = case["stride"]
    out = np.zeros((case["out_height"], case["out_width"], case["out_channels"]), dtype=np.int64)
    wide = window.astype(np.int64)
    weight = case["weight"].astype(np.int64)
    for r in range(case["rows"]):
        for s in range(case["cols"]):
            taps = wide[r:r + stride * case["out_height"]:stride, s:s + stride * case["out_width"]:stride]
            if case["kind"] == 1:
                out += taps * weight[:, r, s][None, None, :]
            else:
                out += np.einsum("yxc,mc->yxm", taps, weight[:, r, s, :])
    return out


def wrap32(values):
    return ((values + (1 << 31)) % (1 << 32)) - (1 << 31)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="folder of dumped layer files")
    args = parser.parse_args()
    paths = sorted(glob.glob(os.path.join(args.folder, "*.txt")))
    if not paths:
        print(f"check_accumulators: no layer files in {args.folder}")
        return 1
    passed = failed = 0
    for path in paths:
        name = os.path.basename(path)
        case = read_case(path)
        window = padded_input(case)
        expected = wrap32(case["acc"])
        by_onnx = wrap32(onnx_accumulators(case, window))
        by_numpy = wrap32(numpy_accumulators(case, window))
        good = np.array_equal(expected, by_onnx) and np.array_equal(expected, by_numpy)
        if good and case["post"] is not None:
            if not np.array_equal(post_process(case), case["result"]):
                good = False
                print(f"check_accumulators: {name}: post-processed result differs from the testbench")
        if good and case["from"] is not None:
            source = os.path.join(args.folder, case["from"] + ".txt")
            if not os.path.exists(source) or not np.array_equal(
                    read_case(source)["result"], case["input"].reshape(-1).astype(np.int64)):
                good = False
                print(f"check_accumulators: {name}: input is not the result of {case['from']}")
        if good:
            passed += 1
            print(f"check_accumulators: {name}: {expected.size} accumulators agree")
        elif np.array_equal(expected, by_onnx) and np.array_equal(expected, by_numpy):
            failed += 1
        else:
            failed += 1
            where = np.argwhere((expected != by_onnx) | (expected != by_numpy))[0]
            y, x, m = (int(value) for value in where)
            print(f"check_accumulators: {name}: mismatch at y {y} x {x} channel {m}: testbench "
                  f"{expected[y, x, m]}, ConvInteger {by_onnx[y, x, m]}, NumPy {by_numpy[y, x, m]}")
    print(f"check_accumulators: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
