# ============================================================================
# onnxexport.py
# Ensemble as an ONNX tree-ensemble regressor
# ============================================================================

import numpy as np


def to_onnx(ensemble, features=64):
    """ai.onnx.ml TreeEnsembleRegressor with the ensemble's exact arithmetic.

    Nodes use BRANCH_GT with the true branch to the right child, so a node
    sends the vector right when the value is greater than the threshold.
    Features and thresholds are int16 and every partial sum stays below 2^24,
    so float32 reproduces the integer score exactly.
    """
    from onnx import TensorProto, helper

    attributes = {name: [] for name in (
        "nodes_treeids", "nodes_nodeids", "nodes_featureids", "nodes_values", "nodes_modes",
        "nodes_truenodeids", "nodes_falsenodeids", "target_treeids", "target_nodeids",
        "target_ids", "target_weights")}

    for tree_id, tree in enumerate(ensemble.trees):
        internal = 1 << tree.depth
        for heap in range(1, 2 * internal):
            attributes["nodes_treeids"].append(tree_id)
            attributes["nodes_nodeids"].append(heap)
            if heap < internal:
                attributes["nodes_featureids"].append(tree.features[heap])
                attributes["nodes_values"].append(float(tree.thresholds[heap]))
                attributes["nodes_modes"].append("BRANCH_GT")
                attributes["nodes_truenodeids"].append(2 * heap + 1)
                attributes["nodes_falsenodeids"].append(2 * heap)
            else:
                attributes["nodes_featureids"].append(0)
                attributes["nodes_values"].append(0.0)
                attributes["nodes_modes"].append("LEAF")
                attributes["nodes_truenodeids"].append(0)
                attributes["nodes_falsenodeids"].append(0)
                attributes["target_treeids"].append(tree_id)
                attributes["target_nodeids"].append(heap)
                attributes["target_ids"].append(0)
                attributes["target_weights"].append(float(tree.leaves[heap - internal]))

    node = helper.make_node("TreeEnsembleRegressor", ["features"], ["score"], domain="ai.onnx.ml",
                            n_targets=1, aggregate_function="SUM", post_transform="NONE",
                            **attributes)
    graph = helper.make_graph(
        [node], "ofg_ensemble",
        [helper.make_tensor_value_info("features", TensorProto.FLOAT, [None, features])],
        [helper.make_tensor_value_info("score", TensorProto.FLOAT, [None, 1])])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17),
                                                    helper.make_opsetid("ai.onnx.ml", 3)])
    model.ir_version = 9
    return model


def onnx_scores(ensemble, vectors):
    """Scores of int16 feature vectors under onnxruntime, as integers."""
    import onnxruntime

    session = onnxruntime.InferenceSession(to_onnx(ensemble).SerializeToString(),
                                           providers=["CPUExecutionProvider"])
    batch = np.asarray(vectors, dtype=np.int16).astype(np.float32)
    (scores,) = session.run(None, {"features": batch})
    result = scores[:, 0]
    if not np.all(result == np.round(result)):
        raise ValueError("non-integer score from onnxruntime")
    return [int(value) for value in result]
