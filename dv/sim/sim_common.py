"""SA file format and scapy SAs shared by make_cases.py and check_out.py."""

from dataclasses import dataclass, field
from typing import List, Optional

from scapy.all import IP
from scapy.layers.ipsec import ESP, SecurityAssociation

DF_POLICIES = ("copy", "set", "clear")


@dataclass
class Sa:
    direction: str
    index: int
    spi: int
    key: bytes
    salt: bytes
    aes256: bool
    esn: bool
    prefrag: bool
    df: str
    ttl: int
    mtu: int
    tunnel_source: str
    tunnel_destination: str
    seq: int


@dataclass
class SaFile:
    sas: List[Sa] = field(default_factory=list)
    routes: List[tuple] = field(default_factory=list)
    default: Optional[int] = None
    ras: bool = False

    def outbound(self, index):
        return next((s for s in self.sas if s.direction == "out" and s.index == index), None)

    def inbound_by_spi(self, spi):
        return next((s for s in self.sas if s.direction == "in" and s.spi == spi), None)

    def outbound_by_spi(self, spi):
        return next((s for s in self.sas if s.direction == "out" and s.spi == spi), None)

    def route(self, destination):
        value = address_value(destination)
        for network, length, index in self.routes:
            mask = (0xFFFFFFFF << (32 - length)) & 0xFFFFFFFF if length else 0
            if value & mask == address_value(network) & mask:
                return index
        return self.default


def address_value(text):
    a, b, c, d = (int(x) for x in text.split("."))
    return a << 24 | b << 16 | c << 8 | d


def sa_line(sa):
    return "sa %s %d 0x%08x %s %s %d %d %d %s %d %d %s %s 0x%x" % (
        sa.direction, sa.index, sa.spi, sa.key.hex(), sa.salt.hex(), sa.aes256, sa.esn,
        sa.prefrag, sa.df, sa.ttl, sa.mtu, sa.tunnel_source, sa.tunnel_destination, sa.seq)


def read_sa_file(path):
    result = SaFile()
    with open(path) as f:
        for text in f:
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            if words[0] == "sa":
                w = words[1:]
                result.sas.append(Sa(w[0], int(w[1], 0), int(w[2], 0), bytes.fromhex(w[3]),
                                     bytes.fromhex(w[4]), w[5] == "1", w[6] == "1", w[7] == "1",
                                     w[8], int(w[9], 0), int(w[10], 0), w[11], w[12],
                                     int(w[13], 0)))
            elif words[0] == "route":
                network, _, length = words[1].partition("/")
                result.routes.append((network, int(length or 32), int(words[2], 0)))
            elif words[0] == "default":
                result.default = int(words[1], 0)
            elif words[0] == "ras":
                result.ras = words[1] == "on"
    return result


def scapy_sa(sa, tunnel=None):
    """scapy's own ESP with AES-GCM (RFC 4106) for one SA."""
    if tunnel is None:
        tunnel = IP(src=sa.tunnel_source, dst=sa.tunnel_destination)
    return SecurityAssociation(ESP, spi=sa.spi, crypt_algo="AES-GCM", crypt_key=sa.key + sa.salt,
                               tunnel_header=tunnel, esn_en=sa.esn, esn=0)
