# Keys that the model reads, with their defaults. Other keys pass through.
DEFAULTS = {
    "frames": "2",
    "seed": "1",
    "snr_db": "none",
    "mods": "qpsk",
    "zc_root": "25",
    "backoff": "32",
    "llr_scale": "64",
    "tx_epoch": "0",
    "wiener_set": "0",
    "decoy": "none",
}


def read(path):
    cfg = {}
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, _, value = line.partition(" ")
            cfg[key] = value.strip()
    return cfg


def with_defaults(cfg):
    full = dict(DEFAULTS)
    full.update(cfg)
    return full


def write(path, cfg):
    with open(path, "w") as f:
        for key, value in cfg.items():
            f.write(f"{key} {value}\n")


def as_list(value, kind=str):
    return [kind(v) for v in value.replace(",", " ").split()]


def snr_db(cfg):
    value = cfg.get("snr_db", "none")
    return None if value in ("none", "") else float(value)
