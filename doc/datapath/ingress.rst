pzl_ingress
-----------

To be written.
