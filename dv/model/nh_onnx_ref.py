"""Independent INT32 accumulators from onnxruntime (CPU).

ONNX graphs with one MatMulInteger or ConvInteger node are built in code and
run with onnxruntime; nothing here uses the reference model.  Inputs are
NumPy arrays of int8 or uint8 values.

* ``matmul_integer(a, b, a_zp, b_zp)``: a [M, K], b [K, N], a_zp scalar,
  b_zp per column [N]; returns int32 [M, N].
* ``conv_integer(x, w, x_zp, w_zp, strides, dilations)``: x NHWC
  [B, H, W, C] already padded, w [N, KH, KW, C]; returns int32
  [B, OH, OW, N].
* ``dwconv_integer(x, w, x_zp, w_zp, strides, dilations)``: x NHWC, w
  [KH, KW, C]; group = C; returns int32 [B, OH, OW, C].

Operands are passed to onnxruntime as uint8: a signed operand is
re-expressed by adding 128 to its values and to its zero point, which keeps
every difference ``x - zp``.  The uint8 x int8 kernels of onnxruntime on
AVX2 hosts multiply pairs with a 16-bit saturating instruction and return
wrong sums for large operands; the uint8 x uint8 path is exact (the
self-tests compare it against NumPy).  ConvInteger takes a per-tensor weight
zero point only, so output channels are run in groups that share one zero
point (depthwise: one ConvInteger with group = channels of the group).
"""

import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper

_ONNX_TYPE = {np.dtype(np.uint8): TensorProto.UINT8, np.dtype(np.int8): TensorProto.INT8}
_OPSET = 13


def _session(node, inputs, output_name, output_shape):
    graph = helper.make_graph(
        [node],
        "nh_ref",
        [helper.make_tensor_value_info(name, _ONNX_TYPE[arr.dtype], list(arr.shape))
         for name, arr in inputs],
        [helper.make_tensor_value_info(output_name, TensorProto.INT32, output_shape)],
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", _OPSET)])
    model.ir_version = min(model.ir_version, 8)
    onnx.checker.check_model(model)
    options = ort.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    options.log_severity_level = 3
    return ort.InferenceSession(model.SerializeToString(), options,
                                providers=["CPUExecutionProvider"])


def _run(node, inputs, output_shape):
    sess = _session(node, inputs, "y", output_shape)
    return sess.run(["y"], dict(inputs))[0]


def _to_unsigned(values, zp):
    """Values and zero point as uint8 with the same differences."""
    values = np.asarray(values)
    zp = np.asarray(zp, dtype=np.int64)
    if values.dtype == np.int8:
        return (values.astype(np.int16) + 128).astype(np.uint8), (zp + 128).astype(np.uint8)
    if np.any(zp < 0) or np.any(zp > 255):
        raise ValueError("a uint8 zero point is 0..255")
    return values.astype(np.uint8), zp.astype(np.uint8)


def _zp_array(zp, dtype, shape=None):
    arr = np.asarray(zp, dtype=np.int64)
    if shape is not None:
        arr = arr.reshape(shape)
    return arr.astype(dtype)


def matmul_integer(a, b, a_zp, b_zp):
    """MatMulInteger with per-tensor a_zp and per-column b_zp."""
    a_u, a_zp_u = _to_unsigned(a, a_zp)
    b_u, b_zp_u = _to_unsigned(b, np.broadcast_to(np.asarray(b_zp), (b.shape[1],)))
    return _matmul_native(np.ascontiguousarray(a_u), np.ascontiguousarray(b_u), a_zp_u, b_zp_u)


def _matmul_native(a, b, a_zp, b_zp):
    inputs = [
        ("a", a),
        ("b", b),
        ("a_zp", _zp_array(a_zp, a.dtype, ())),
        ("b_zp", _zp_array(b_zp, b.dtype, (b.shape[1],))),
    ]
    node = helper.make_node("MatMulInteger", ["a", "b", "a_zp", "b_zp"], ["y"])
    return _run(node, inputs, [a.shape[0], b.shape[1]])


def _conv_native(x_nchw, w_oihw, x_zp, w_zp, strides, dilations, group):
    inputs = [
        ("x", np.ascontiguousarray(x_nchw)),
        ("w", np.ascontiguousarray(w_oihw)),
        ("x_zp", _zp_array(x_zp, x_nchw.dtype, ())),
        ("w_zp", _zp_array(w_zp, w_oihw.dtype, ())),
    ]
    node = helper.make_node(
        "ConvInteger",
        ["x", "w", "x_zp", "w_zp"],
        ["y"],
        strides=list(strides),
        dilations=list(dilations),
        group=group,
        pads=[0, 0, 0, 0],
    )
    kh, kw = w_oihw.shape[2], w_oihw.shape[3]
    oh = (x_nchw.shape[2] - (kh - 1) * dilations[0] - 1) // strides[0] + 1
    ow = (x_nchw.shape[3] - (kw - 1) * dilations[1] - 1) // strides[1] + 1
    return _run(node, inputs, [x_nchw.shape[0], w_oihw.shape[0], oh, ow])


def _conv_any(x_nchw, w_oihw, x_zp, w_zp, strides, dilations, group):
    """ConvInteger with a scalar weight zero point, on uint8 operands."""
    x_u, x_zp_u = _to_unsigned(x_nchw, x_zp)
    w_u, w_zp_u = _to_unsigned(w_oihw, w_zp)
    return _conv_native(x_u, w_u, x_zp_u, w_zp_u, strides, dilations, group)


def _zp_groups(w_zp, count):
    """Channel index lists sharing one weight zero point (ConvInteger on
    onnxruntime takes a per-tensor weight zero point only)."""
    w_zp = np.broadcast_to(np.asarray(w_zp), (count,))
    groups = {}
    for ch in range(count):
        groups.setdefault(int(w_zp[ch]), []).append(ch)
    return groups


def conv_integer(x, w, x_zp, w_zp, strides=(1, 1), dilations=(1, 1)):
    """ConvInteger of NHWC input x and OHWI weights w, per-channel w_zp."""
    x_nchw = np.transpose(x, (0, 3, 1, 2))
    w_oihw = np.transpose(w, (0, 3, 1, 2))
    y = None
    for zp, chans in _zp_groups(w_zp, w.shape[0]).items():
        part = _conv_any(x_nchw, w_oihw[chans], x_zp, np.asarray(zp).astype(w.dtype), strides,
                         dilations, 1)
        if y is None:
            y = np.zeros((part.shape[0], w.shape[0]) + part.shape[2:], dtype=np.int32)
        y[:, chans] = part
    return np.transpose(y, (0, 2, 3, 1))


def dwconv_integer(x, w, x_zp, w_zp, strides=(1, 1), dilations=(1, 1)):
    """Depthwise ConvInteger (group = channels) of NHWC x and [KH, KW, C] weights."""
    x_nchw = np.transpose(x, (0, 3, 1, 2))
    w_oihw = np.transpose(w, (2, 0, 1))[:, None, :, :]
    y = None
    for zp, chans in _zp_groups(w_zp, x.shape[3]).items():
        part = _conv_any(x_nchw[:, chans], w_oihw[chans], x_zp, np.asarray(zp).astype(w.dtype),
                         strides, dilations, len(chans))
        if y is None:
            y = np.zeros((part.shape[0], x.shape[3]) + part.shape[2:], dtype=np.int32)
        y[:, chans] = part
    return np.transpose(y, (0, 2, 3, 1))
