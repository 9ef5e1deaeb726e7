#!/usr/bin/env python3
# ============================================================================
# onnx_check.py : classifier results against an onnxruntime network
# ============================================================================

import sys

try:
    import numpy as np
    import onnx
    from onnx import TensorProto, helper, numpy_helper
    import onnxruntime as ort
except ImportError as error:
    print(f"FAIL onnx_import: {error}")
    sys.exit(1)

ROWS = 136
FEATURES = 128
HIDDEN1 = 256
HIDDEN2 = 128
CLASSES = 32
OPSET = 13


def read_cases(path):
    networks = {}
    events = []
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "network":
                current = {"margin": int(fields[2]), "rows": [None] * ROWS}
                networks[int(fields[1])] = current
            elif fields[0] == "row":
                weights = int(fields[2], 16)
                thresholds = [int(text, 16) for text in fields[3:7]]
                current["rows"][int(fields[1])] = (weights, thresholds)
            elif fields[0] == "event":
                events.append({
                    "network": int(fields[1]),
                    "features": int(fields[2], 16),
                    "winner": int(fields[3]),
                    "best": int(fields[4]),
                    "runner_up": int(fields[5]),
                    "ambiguous": int(fields[6]),
                })
    return networks, events


def plus_minus(value, count):
    bits = np.array([(value >> index) & 1 for index in range(count)], dtype=np.float32)
    return 2.0 * bits - 1.0


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


# ---- Graph -----------------------------------------------------------------


def hidden_layer(prefix, source, weights, thresholds, flips, inputs, nodes, initializers):
    # pc >= T with pc = (dot + N) / 2 is dot >= 2T - N in the +-1 domain
    levels = np.array([2.0 * t - inputs for t in thresholds], dtype=np.float32)
    initializers += [
        numpy_helper.from_array(weights, f"{prefix}_weights"),
        numpy_helper.from_array(levels, f"{prefix}_levels"),
        numpy_helper.from_array(np.array(flips, dtype=bool), f"{prefix}_flips"),
    ]
    nodes += [
        helper.make_node("MatMul", [source, f"{prefix}_weights"], [f"{prefix}_dot"]),
        helper.make_node("GreaterOrEqual", [f"{prefix}_dot", f"{prefix}_levels"], [f"{prefix}_above"]),
        helper.make_node("Xor", [f"{prefix}_above", f"{prefix}_flips"], [f"{prefix}_bits"]),
        helper.make_node("Where", [f"{prefix}_bits", "plus_one", "minus_one"], [f"{prefix}_out"]),
    ]
    return f"{prefix}_out"


def build_model(network):
    rows = network["rows"]
    w1 = np.zeros((FEATURES, HIDDEN1), dtype=np.float32)
    t1, f1 = [0] * HIDDEN1, [False] * HIDDEN1
    for r in range(64):
        weights, thresholds = rows[r]
        bits = plus_minus(weights, 512)
        for g in range(4):
            neuron = 4 * r + g
            w1[:, neuron] = bits[128 * g:128 * g + 128]
            t1[neuron] = thresholds[g] & 0x7FFF
            f1[neuron] = bool(thresholds[g] >> 15)

    w2 = np.zeros((HIDDEN1, HIDDEN2), dtype=np.float32)
    t2, f2 = [0] * HIDDEN2, [False] * HIDDEN2
    for r in range(64, 128):
        weights, thresholds = rows[r]
        bits = plus_minus(weights, 512)
        for g in range(2):
            neuron = 2 * (r - 64) + g
            w2[:, neuron] = bits[256 * g:256 * g + 256]
            t2[neuron] = thresholds[g] & 0x7FFF
            f2[neuron] = bool(thresholds[g] >> 15)

    w3 = np.zeros((HIDDEN2, CLASSES), dtype=np.float32)
    offsets = np.zeros(CLASSES, dtype=np.float32)
    for r in range(128, 136):
        weights, thresholds = rows[r]
        bits = plus_minus(weights, 512)
        for g in range(4):
            cls = 4 * (r - 128) + g
            w3[:, cls] = bits[128 * g:128 * g + 128]
            offsets[cls] = signed16(thresholds[g])

    nodes = []
    initializers = [
        numpy_helper.from_array(np.array(1.0, dtype=np.float32), "plus_one"),
        numpy_helper.from_array(np.array(-1.0, dtype=np.float32), "minus_one"),
    ]
    h1 = hidden_layer("layer1", "x", w1, t1, f1, FEATURES, nodes, initializers)
    h2 = hidden_layer("layer2", h1, w2, t2, f2, HIDDEN1, nodes, initializers)

    # Class score pc + offset with pc = dot / 2 + N / 2
    initializers += [
        numpy_helper.from_array(w3, "layer3_weights"),
        numpy_helper.from_array(np.array(0.5, dtype=np.float32), "half"),
        numpy_helper.from_array(offsets + HIDDEN2 / 2.0, "layer3_offsets"),
    ]
    nodes += [
        helper.make_node("MatMul", [h2, "layer3_weights"], ["layer3_dot"]),
        helper.make_node("Mul", ["layer3_dot", "half"], ["layer3_half"]),
        helper.make_node("Add", ["layer3_half", "layer3_offsets"], ["scores"]),
    ]
    graph = helper.make_graph(
        nodes, "brn_bnn", [helper.make_tensor_value_info("x", TensorProto.FLOAT, [None, FEATURES])],
        [helper.make_tensor_value_info("scores", TensorProto.FLOAT, [None, CLASSES])], initializers)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    model.ir_version = min(model.ir_version, 8)
    onnx.checker.check_model(model)
    return model


# ---- Comparison ---------------------------------------------------------------


def check_network(index, network, events):
    model = build_model(network)
    session = ort.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    inputs = np.stack([plus_minus(event["features"], FEATURES) for event in events])
    scores = session.run(["scores"], {"x": inputs})[0]
    failures = 0
    for event, row in zip(events, scores):
        values = np.rint(row).astype(np.int64)
        if not np.allclose(row, values):
            failures += 1
            continue
        winner = int(np.argmax(values))  # first index among equal maxima
        best = int(values[winner])
        runner_up = int(np.max(np.delete(values, winner)))
        ambiguous = int(best - runner_up < network["margin"])
        expected = (winner, best, runner_up, ambiguous)
        seen = (event["winner"], event["best"], event["runner_up"], event["ambiguous"])
        if expected != seen:
            failures += 1
            if failures <= 3:
                print(f"  network {index}: onnxruntime {expected}, RTL {seen}")
    return failures


def main():
    if len(sys.argv) != 2:
        print("FAIL onnx_check: usage onnx_check.py CASES")
        return 1
    try:
        networks, events = read_cases(sys.argv[1])
    except OSError as error:
        print(f"FAIL onnx_check: {error}")
        return 1
    if not networks or not events:
        print("FAIL onnx_check: no networks or events in the dump")
        return 1

    print(f"onnxruntime {ort.__version__}, onnx {onnx.__version__}")
    passed = failed = 0
    for index, network in sorted(networks.items()):
        chosen = [event for event in events if event["network"] == index]
        if not chosen:
            continue
        failures = check_network(index, network, chosen)
        if failures:
            print(f"FAIL onnx_network_{index}: {failures} of {len(chosen)} events differ")
            failed += 1
        else:
            print(f"PASS onnx_network_{index}: {len(chosen)} events")
            passed += 1
    print(f"onnx networks: {passed} matched, {failed} differ")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
