// ============================================================================
// ofg_msg.f
// Sources of the msg unit
// ============================================================================

rtl/msg/ofg_msg_tables.v
rtl/msg/ofg_msg_field.v
rtl/msg/ofg_msg_frame.v
rtl/msg/ofg_msg_queue.v
rtl/msg/ofg_msg_walk.v
rtl/msg/ofg_msg_quant.v
rtl/msg/ofg_msg_receive.v
rtl/msg/ofg_msg_output.v
rtl/msg/ofg_msg.v
