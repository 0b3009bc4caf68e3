Latency bound
=============
