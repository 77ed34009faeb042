# =============================================================================
# gates_ports.py : payload outputs and their qualifying valids
# =============================================================================

# Each unit's payload outputs with the output valid that qualifies them, from
# the port names, the stream table of the microarchitecture and the AXI
# channels of the specification. A payload output must be known in every cycle
# in which its valid is high. Every output that is not listed here is a
# control output and must be known in every cycle after reset. A valid of
# several bits qualifies an output of as many equal elements bit by bit
# (element i by valid bit i).

AXI_ADDRESS = ["id", "addr", "len", "size", "burst", "lock", "cache", "prot"]
AXI_WRITE_DATA = ["wdata", "wstrb", "wlast"]


def axi_master(prefix, channels, address=AXI_ADDRESS):
    """Address and write data fields of the AXI master channels given (aw, w, ar)."""
    table = {}
    for channel in channels:
        fields = AXI_WRITE_DATA if channel == "w" else [channel + name for name in address]
        table.update({f"{prefix}_{name}": f"{prefix}_{channel}valid" for name in fields})
    return table


# -----------------------------------------------------------------------------
# Record execution
# -----------------------------------------------------------------------------

NFM_EXEC = {
    "exec_write_line":         "exec_write_valid",
    "exec_write_dirty":        "exec_write_valid",
    "exec_write_epoch":        "exec_write_valid",
    "exec_write_data":         "exec_write_valid",
    "exec_tag_flight_line":    "exec_tag_flight_valid",
    "exec_out_claim_channel":  "exec_out_claim_valid",
    "exec_out_export":         "exec_out_export_valid",
    "exec_cmd_done_slot":      "exec_cmd_done_valid",
    "exec_cmd_done_exported":  "exec_cmd_done_valid",
    "exec_cmd_done_ring_full": "exec_cmd_done_valid",
}

# -----------------------------------------------------------------------------
# Timeout scan
# -----------------------------------------------------------------------------

NFM_EXPORT = {
    "export_rcache_op": "export_rcache_op_valid",
}

# -----------------------------------------------------------------------------
# Parser
# -----------------------------------------------------------------------------

NFM_PARSE = {
    "parse_exact_parsed": "parse_exact_valid",
}

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

NFM_CSR = {
    "s_csr_bresp": "s_csr_bvalid",
    "s_csr_rdata": "s_csr_rvalid",
    "s_csr_rresp": "s_csr_rvalid",
}

# -----------------------------------------------------------------------------
# Delivery
# -----------------------------------------------------------------------------

NFM_OUT = {
    "out_pbuf_read_handle":     "out_pbuf_read_valid",
    "out_pbuf_read_byte_count": "out_pbuf_read_valid",
    "out_pbuf_free_handle":     "out_pbuf_free_valid",
    **axi_master("m_host", ["aw", "w"], address=AXI_ADDRESS[:5]),
}

# -----------------------------------------------------------------------------
# Record cache
# -----------------------------------------------------------------------------

NFM_RCACHE = {
    "rcache_cmd_done_slot":      "rcache_cmd_done_valid",
    "rcache_cmd_done_exported":  "rcache_cmd_done_valid",
    "rcache_cmd_done_ring_full": "rcache_cmd_done_valid",
    "exec_out_claim_channel":    "exec_out_claim_valid",
    "exec_out_export":           "exec_out_export_valid",
    **axi_master("m_dram", ["aw", "w", "ar"]),
}

# -----------------------------------------------------------------------------
# Ingress
# -----------------------------------------------------------------------------

NFM_RX = {
    "rx_parse_desc": "rx_parse_valid",
    "rx_pbuf_write": "rx_pbuf_write_valid",
    "rx_pbuf_link":  "rx_pbuf_link_valid",
    "rx_pbuf_free":  "rx_pbuf_free_valid",
}

# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------

NFM_TOP = {
    "s_csr_bresp": "s_csr_bvalid",
    "s_csr_rdata": "s_csr_rvalid",
    "s_csr_rresp": "s_csr_rvalid",
    **axi_master("m_host", ["aw", "w", "ar"]),
    **axi_master("m_dram", ["aw", "w", "ar"]),
}

QUALIFIED = {
    "nfm_exec":   NFM_EXEC,
    "nfm_export": NFM_EXPORT,
    "nfm_parse":  NFM_PARSE,
    "nfm_csr":    NFM_CSR,
    "nfm_out":    NFM_OUT,
    "nfm_rcache": NFM_RCACHE,
    "nfm_rx":     NFM_RX,
    "nfm_top":    NFM_TOP,
}


# Valid and ready pairs whose handshakes are counted, to show the traffic that
# a netlist test carried through the ports

HANDSHAKES = {
    "nfm_top": [
        ("mac0_rx_tvalid", "rx_mac0_tready"),
        ("mac1_rx_tvalid", "rx_mac1_tready"),
        ("m_host_awvalid", "m_host_awready"),
        ("m_host_wvalid", "m_host_wready"),
        ("m_host_arvalid", "m_host_arready"),
        ("m_dram_awvalid", "m_dram_awready"),
        ("m_dram_wvalid", "m_dram_wready"),
        ("m_dram_arvalid", "m_dram_arready"),
        ("m_dram_rvalid", "m_dram_rready"),
    ],
}


def port_classes(unit, outputs):
    """Control outputs and payload outputs with their valids, for the given output names."""
    table = QUALIFIED.get(unit, {})
    missing = [name for name in table if name not in outputs]
    missing += [valid for valid in set(table.values()) if valid not in outputs]
    if missing:
        raise ValueError(f"{unit}: the payload table names no such output {sorted(set(missing))}")
    control = [name for name in outputs if name not in table]
    payload = {name: table[name] for name in outputs if name in table}
    return control, payload
