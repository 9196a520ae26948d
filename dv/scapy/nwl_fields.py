# =============================================================================
# nwl_fields.py : Seeded random addresses for the Scapy scripts
# =============================================================================
import ipaddress
import random


class FieldRandom(random.Random):
    """Seeded random numbers that also draw MAC and IP addresses."""

    def mac(self):
        return ":".join("%02x" % self.randrange(256) for _ in range(6))

    def ip4(self):
        return str(ipaddress.IPv4Address(self.getrandbits(32)))

    def ip6(self):
        return str(ipaddress.IPv6Address(self.getrandbits(128)))
