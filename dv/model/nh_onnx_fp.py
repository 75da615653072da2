"""Independent FP32 results from onnxruntime (CPU) for BF16 layers.

onnxruntime's CPU provider has no BF16 MatMul or Conv kernel (a BF16 graph
fails with NOT_IMPLEMENTED), so BF16 operands are widened to FP32 exactly
here (BF16 is the upper half of FP32) and onnxruntime runs FP32 MatMul and
Conv in its own summation order. The result is not bit exact against the
block's even/odd order; tests compare it within the bound of that order.
Nothing here uses the reference model.

* ``matmul_f32(a, b)``: a [M, K], b [K, N] float32; returns [M, N].
* ``conv_f32(x, w, strides, dilations)``: x NHWC [B, H, W, C] already
  padded, w [N, KH, KW, C]; returns [B, OH, OW, N].
* ``dwconv_f32(x, w, strides, dilations)``: x NHWC, w [KH, KW, C], group C;
  returns [B, OH, OW, C].
* ``widen_bf16(bits)``: float32 values of BF16 bit patterns.
* ``widen_fp8(codes, name)``: float32 values of FP8 codes ('e4m3': ONNX
  FLOAT8E4M3FN, 'e5m2': FLOAT8E5M2) by onnxruntime's own Cast to FLOAT, so
  that FP8 layers get a decoding independent of ml_dtypes and of the model.
"""

import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper

_OPSET = 13


def widen_bf16(bits):
    return (np.asarray(bits, dtype=np.uint32) << 16).view(np.float32)


_FP8_TYPES = {"e4m3": TensorProto.FLOAT8E4M3FN, "e5m2": TensorProto.FLOAT8E5M2}
_FP8_OPSET = 19  # the first opset with the FP8 tensor types in Cast


def widen_fp8(codes, name):
    codes = np.ascontiguousarray(np.asarray(codes, dtype=np.uint8))
    if codes.size == 0:
        return np.zeros(codes.shape, dtype=np.float32)
    init = helper.make_tensor("c", _FP8_TYPES[name], [codes.size], codes.tobytes(), raw=True)
    node = helper.make_node("Cast", ["c"], ["y"], to=TensorProto.FLOAT)
    graph = helper.make_graph(
        [node], "nh_fp8_widen", [],
        [helper.make_tensor_value_info("y", TensorProto.FLOAT, [codes.size])],
        initializer=[init])  # yapf: disable
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", _FP8_OPSET)])
    model.ir_version = min(model.ir_version, 9)
    onnx.checker.check_model(model)
    options = ort.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    options.log_severity_level = 3
    sess = ort.InferenceSession(model.SerializeToString(), options,
                                providers=["CPUExecutionProvider"])
    return sess.run(["y"], {})[0].reshape(codes.shape)


def _run(node, inputs, out_shape):
    graph = helper.make_graph(
        [node], "nh_fp_ref",
        [helper.make_tensor_value_info(name, TensorProto.FLOAT, list(arr.shape))
         for name, arr in inputs],
        [helper.make_tensor_value_info("y", TensorProto.FLOAT, out_shape)],
    )  # yapf: disable
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", _OPSET)])
    model.ir_version = min(model.ir_version, 8)
    onnx.checker.check_model(model)
    options = ort.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    options.log_severity_level = 3
    sess = ort.InferenceSession(model.SerializeToString(), options,
                                providers=["CPUExecutionProvider"])
    feeds = {name: np.ascontiguousarray(arr, dtype=np.float32) for name, arr in inputs}
    return sess.run(["y"], feeds)[0]


def matmul_f32(a, b):
    node = helper.make_node("MatMul", ["a", "b"], ["y"])
    return _run(node, [("a", a), ("b", b)], [a.shape[0], b.shape[1]])


def _conv(x, w_oihw, strides, dilations, group):
    x_nchw = np.transpose(x, (0, 3, 1, 2))
    node = helper.make_node("Conv", ["x", "w"], ["y"], strides=list(strides),
                            dilations=list(dilations), group=group)
    batch, _, height, width = x_nchw.shape
    n, _, kh, kw = w_oihw.shape
    oh = (height - (kh - 1) * dilations[0] - 1) // strides[0] + 1
    ow = (width - (kw - 1) * dilations[1] - 1) // strides[1] + 1
    y = _run(node, [("x", x_nchw), ("w", w_oihw)], [batch, n, oh, ow])
    return np.transpose(y, (0, 2, 3, 1))


def conv_f32(x, w, strides, dilations):
    return _conv(x, np.transpose(w, (0, 3, 1, 2)), strides, dilations, 1)


def dwconv_f32(x, w, strides, dilations):
    # [KH, KW, C] -> [C, 1, KH, KW]
    return _conv(x, np.transpose(w, (2, 0, 1))[:, None, :, :], strides, dilations, x.shape[3])
