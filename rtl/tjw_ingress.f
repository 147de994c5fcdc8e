tjw_ingress.v
